// Pipelined vectoring CORDIC that gives the preamble phase modulo one UI.
module crb_tr_cordic (
    clk,
    rst_n,
    vec_valid,
    vec_tag,
    vec_i,
    vec_q,
    angle_valid,
    angle_tag,
    angle
);

  `include "crb_defs.vh"

  parameter TAG_W = 2;

  localparam GUARD = 4;
  localparam XY_W = CRB_TR_VEC_W + GUARD + 2;  // sign, growth and guard bits
  localparam Z_W = CRB_TR_ANGLE_W + 2;
  localparam STAGES = 3;

  // Arctangents of 2^-i in 2^-10 UI, a quarter turn being one UI.
  localparam [Z_W-1:0] ATAN0 = 512;
  localparam [Z_W-1:0] ATAN1 = 302;
  localparam [Z_W-1:0] ATAN2 = 160;
  localparam [Z_W-1:0] ATAN3 = 81;
  localparam [Z_W-1:0] ATAN4 = 41;
  localparam [Z_W-1:0] ATAN5 = 20;
  localparam [Z_W-1:0] ATAN6 = 10;
  localparam [Z_W-1:0] ATAN7 = 5;
  localparam [Z_W-1:0] ATAN8 = 3;

  input wire clk;
  input wire rst_n;
  input wire vec_valid;
  input wire [TAG_W-1:0] vec_tag;
  input wire [CRB_TR_VEC_W-1:0] vec_i;
  input wire [CRB_TR_VEC_W-1:0] vec_q;
  output wire angle_valid;
  output wire [TAG_W-1:0] angle_tag;
  output reg [CRB_TR_ANGLE_W-1:0] angle;

  // One micro-rotation toward the x axis, packed as {x, y, z}.
  function [2*XY_W+Z_W-1:0] rotate;
    input [XY_W-1:0] x;
    input [XY_W-1:0] y;
    input [Z_W-1:0] z;
    input integer shift;
    input [Z_W-1:0] step;
    reg [XY_W-1:0] x_shifted;
    reg [XY_W-1:0] y_shifted;
    begin
      x_shifted = $unsigned($signed(x) >>> shift);
      y_shifted = $unsigned($signed(y) >>> shift);
      if (y[XY_W-1]) begin
        rotate = {x - y_shifted, y + x_shifted, z - step};
      end else begin
        rotate = {x + y_shifted, y - x_shifted, z + step};
      end
    end
  endfunction

  // VALID AND TAG PIPELINE
  reg [STAGES-1:0] cordic_valid_q;
  reg [STAGES*TAG_W-1:0] cordic_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {STAGES{1'b0}};
      cordic_tag_q   <= {(STAGES * TAG_W) {1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[STAGES-2:0], vec_valid};
      cordic_tag_q   <= {cordic_tag_q[(STAGES-1)*TAG_W-1:0], vec_tag};
    end
  end

  assign angle_valid = cordic_valid_q[STAGES-1];
  assign angle_tag   = cordic_tag_q[(STAGES-1)*TAG_W+:TAG_W];

  // QUADRANT FOLD
  // The phase is wanted modulo a quarter turn, so the vector is turned into
  // the first quadrant and the quadrant itself is dropped.
  wire [XY_W-1:0] cordic_in_i = {
    {(XY_W - CRB_TR_VEC_W - GUARD) {vec_i[CRB_TR_VEC_W-1]}}, vec_i, {GUARD{1'b0}}
  };
  wire [XY_W-1:0] cordic_in_q = {
    {(XY_W - CRB_TR_VEC_W - GUARD) {vec_q[CRB_TR_VEC_W-1]}}, vec_q, {GUARD{1'b0}}
  };
  wire cordic_i_pos = ~cordic_in_i[XY_W-1] & (|cordic_in_i);
  wire cordic_q_pos = ~cordic_in_q[XY_W-1] & (|cordic_in_q);
  wire cordic_i_neg = cordic_in_i[XY_W-1];
  wire cordic_q_neg = cordic_in_q[XY_W-1];

  reg [XY_W-1:0] cordic_fold_x;
  reg [XY_W-1:0] cordic_fold_y;

  always @(*) begin
    if (cordic_i_pos && !cordic_q_neg) begin
      cordic_fold_x = cordic_in_i;
      cordic_fold_y = cordic_in_q;
    end else if (!cordic_i_pos && cordic_q_pos) begin
      cordic_fold_x = cordic_in_q;
      cordic_fold_y = -cordic_in_i;
    end else if (cordic_i_neg && !cordic_q_pos) begin
      cordic_fold_x = -cordic_in_i;
      cordic_fold_y = -cordic_in_q;
    end else if (!cordic_i_neg && cordic_q_neg) begin
      cordic_fold_x = -cordic_in_q;
      cordic_fold_y = cordic_in_i;
    end else begin
      cordic_fold_x = cordic_in_i;
      cordic_fold_y = cordic_in_q;
    end
  end

  // STAGE 1
  // The folded vector has y >= 0, so the first rotation is always by -45
  // degrees. A stage holds up to three rotations, so the angle is three
  // clocks behind its vector.
  wire [XY_W-1:0] cordic_x_r0 = cordic_fold_x + cordic_fold_y;
  wire [XY_W-1:0] cordic_y_r0 = cordic_fold_y - cordic_fold_x;
  wire [2*XY_W+Z_W-1:0] cordic_r1 = rotate(cordic_x_r0, cordic_y_r0, ATAN0, 1, ATAN1);
  reg [2*XY_W+Z_W-1:0] cordic_s1;

  always @(posedge clk) begin
    cordic_s1 <= cordic_r1;
  end

  // STAGE 2
  wire [2*XY_W+Z_W-1:0] cordic_r2 = rotate(
      cordic_s1[Z_W+XY_W+:XY_W], cordic_s1[Z_W+:XY_W], cordic_s1[0+:Z_W], 2, ATAN2
  );
  wire [2*XY_W+Z_W-1:0] cordic_r3 = rotate(
      cordic_r2[Z_W+XY_W+:XY_W], cordic_r2[Z_W+:XY_W], cordic_r2[0+:Z_W], 3, ATAN3
  );
  wire [2*XY_W+Z_W-1:0] cordic_r4 = rotate(
      cordic_r3[Z_W+XY_W+:XY_W], cordic_r3[Z_W+:XY_W], cordic_r3[0+:Z_W], 4, ATAN4
  );
  reg [2*XY_W+Z_W-1:0] cordic_s2;

  always @(posedge clk) begin
    cordic_s2 <= cordic_r4;
  end

  // STAGE 3
  // Only the angle is needed from the last rotation, so its vector is left
  // unused.
  wire [2*XY_W+Z_W-1:0] cordic_r5 = rotate(
      cordic_s2[Z_W+XY_W+:XY_W], cordic_s2[Z_W+:XY_W], cordic_s2[0+:Z_W], 5, ATAN5
  );
  wire [2*XY_W+Z_W-1:0] cordic_r6 = rotate(
      cordic_r5[Z_W+XY_W+:XY_W], cordic_r5[Z_W+:XY_W], cordic_r5[0+:Z_W], 6, ATAN6
  );
  wire [2*XY_W+Z_W-1:0] cordic_r7 = rotate(
      cordic_r6[Z_W+XY_W+:XY_W], cordic_r6[Z_W+:XY_W], cordic_r6[0+:Z_W], 7, ATAN7
  );
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*XY_W+Z_W-1:0] cordic_r8 = rotate(
      cordic_r7[Z_W+XY_W+:XY_W], cordic_r7[Z_W+:XY_W], cordic_r7[0+:Z_W], 8, ATAN8
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    angle <= cordic_r8[CRB_TR_ANGLE_W-1:0];
  end

endmodule
