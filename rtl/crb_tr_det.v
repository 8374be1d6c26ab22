// Preamble DFT of the front-end beat, Mueller-Muller sum and error swing of the equalized beat.
module crb_tr_det (
    clk,
    rst_n,
    sfe_data,
    sfe_valid,
    fdts_eq,
    fdts_ideal,
    fdts_valid,
    fdts_fault,
    det_vec_valid,
    det_vec_i,
    det_vec_q,
    det_mm_valid,
    det_mm,
    det_swing,
    det_level,
    det_flagged
);

  `include "crb_defs.vh"

  localparam PROD_W = 2 * CRB_EQ_W;
  localparam PAIR_W = PROD_W + 2;
  localparam MM_STAGES = 3;
  localparam ERR_W = CRB_EQ_W + 1;
  localparam STEP_W = CRB_EQ_W + 2;
  localparam TERM_W = CRB_EQ_W;  // one lane's swing or level, at most 255
  localparam TERM_PAIR_W = TERM_W + 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_FE_BUS_W-1:0] sfe_data;
  input wire sfe_valid;
  input wire [CRB_EQ_BUS_W-1:0] fdts_eq;
  input wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input wire fdts_valid;
  input wire fdts_fault;
  output reg det_vec_valid;
  output reg [CRB_TR_VEC_W-1:0] det_vec_i;
  output reg [CRB_TR_VEC_W-1:0] det_vec_q;
  output wire det_mm_valid;
  output reg [CRB_TR_MM_W-1:0] det_mm;
  output reg [CRB_TR_SUM_W-1:0] det_swing;
  output reg [CRB_TR_SUM_W-1:0] det_level;
  output wire det_flagged;

  genvar lane;

  // PREAMBLE DFT
  // The 2T preamble is a tone at a quarter of the symbol rate, so its
  // four-point DFT bin is formed with signs alone.
  function [CRB_TR_VEC_W-1:0] extend;
    input [CRB_FE_W-1:0] sample;
    begin
      extend = {{(CRB_TR_VEC_W - CRB_FE_W) {sample[CRB_FE_W-1]}}, sample};
    end
  endfunction

  wire [CRB_TR_VEC_W-1:0] det_s0 = extend(sfe_data[0*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s1 = extend(sfe_data[1*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s2 = extend(sfe_data[2*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s3 = extend(sfe_data[3*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s4 = extend(sfe_data[4*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s5 = extend(sfe_data[5*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s6 = extend(sfe_data[6*CRB_FE_W+:CRB_FE_W]);
  wire [CRB_TR_VEC_W-1:0] det_s7 = extend(sfe_data[7*CRB_FE_W+:CRB_FE_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_vec_valid <= 1'b0;
    end else begin
      det_vec_valid <= sfe_valid;
    end
  end

  always @(posedge clk) begin
    det_vec_i <= (det_s0 - det_s2) + (det_s4 - det_s6);
    det_vec_q <= (det_s3 - det_s1) + (det_s7 - det_s5);
  end

  // MUELLER-MULLER PRODUCTS
  // Lane 0 pairs with lane 7 of the beat before, in or out of a sector.
  reg [CRB_EQ_W-1:0] det_last_eq_q;
  reg [CRB_EQ_W-1:0] det_last_ideal_q;

  always @(posedge clk) begin
    det_last_eq_q <= fdts_eq[(CRB_LANES-1)*CRB_EQ_W+:CRB_EQ_W];
    det_last_ideal_q <= fdts_ideal[(CRB_LANES-1)*CRB_EQ_W+:CRB_EQ_W];
  end

  wire [(CRB_LANES+1)*CRB_EQ_W-1:0] det_eq_ext = {fdts_eq, det_last_eq_q};
  wire [(CRB_LANES+1)*CRB_EQ_W-1:0] det_ideal_ext = {fdts_ideal, det_last_ideal_q};

  reg [CRB_LANES*PROD_W-1:0] det_late_s1;  // y(n) d(n-1)
  reg [CRB_LANES*PROD_W-1:0] det_early_s1;  // y(n-1) d(n)

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_mm
      wire signed [CRB_EQ_W-1:0] det_y_now = det_eq_ext[(lane+1)*CRB_EQ_W+:CRB_EQ_W];
      wire signed [CRB_EQ_W-1:0] det_y_before = det_eq_ext[lane*CRB_EQ_W+:CRB_EQ_W];
      wire signed [CRB_EQ_W-1:0] det_d_now = det_ideal_ext[(lane+1)*CRB_EQ_W+:CRB_EQ_W];
      wire signed [CRB_EQ_W-1:0] det_d_before = det_ideal_ext[lane*CRB_EQ_W+:CRB_EQ_W];

      wire signed [  PROD_W-1:0] det_late = det_y_now * det_d_before;
      wire signed [  PROD_W-1:0] det_early = det_y_before * det_d_now;

      always @(posedge clk) begin
        det_late_s1[lane*PROD_W+:PROD_W]  <= det_late;
        det_early_s1[lane*PROD_W+:PROD_W] <= det_early;
      end
    end
  endgenerate

  // MUELLER-MULLER SUM
  function [PAIR_W-1:0] widen;
    input [PROD_W-1:0] product;
    begin
      widen = {{(PAIR_W - PROD_W) {product[PROD_W-1]}}, product};
    end
  endfunction

  reg [4*PAIR_W-1:0] det_pair_s2;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 2) begin : g_pair
      always @(posedge clk) begin
        det_pair_s2[(lane/2)*PAIR_W+:PAIR_W] <=
            (widen(det_late_s1[lane*PROD_W+:PROD_W]) - widen(det_early_s1[lane*PROD_W+:PROD_W])) +
            (widen(det_late_s1[(lane+1)*PROD_W+:PROD_W]) -
             widen(det_early_s1[(lane+1)*PROD_W+:PROD_W]));
      end
    end
  endgenerate

  function [CRB_TR_MM_W-1:0] widen_pair;
    input [PAIR_W-1:0] pair;
    begin
      widen_pair = {{(CRB_TR_MM_W - PAIR_W) {pair[PAIR_W-1]}}, pair};
    end
  endfunction

  always @(posedge clk) begin
    det_mm <= widen_pair(det_pair_s2[0*PAIR_W+:PAIR_W]) + widen_pair(det_pair_s2[1*PAIR_W+:PAIR_W])
        + widen_pair(det_pair_s2[2*PAIR_W+:PAIR_W]) + widen_pair(det_pair_s2[3*PAIR_W+:PAIR_W]);
  end

  // ERROR SWING AND LEVEL
  // The swing of a lane is |v(n) - v(n-1)| with v = y - d, saturated at
  // 255, and the level is |d(n)|, which is at most 128. Both are summed
  // over the beat in step with the Mueller-Muller sum.
  reg [CRB_LANES*TERM_W-1:0] det_swing_s1;
  reg [CRB_LANES*TERM_W-1:0] det_level_s1;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_swing
      wire [CRB_EQ_W-1:0] det_y_now = det_eq_ext[(lane+1)*CRB_EQ_W+:CRB_EQ_W];
      wire [CRB_EQ_W-1:0] det_y_before = det_eq_ext[lane*CRB_EQ_W+:CRB_EQ_W];
      wire [CRB_EQ_W-1:0] det_d_now = det_ideal_ext[(lane+1)*CRB_EQ_W+:CRB_EQ_W];
      wire [CRB_EQ_W-1:0] det_d_before = det_ideal_ext[lane*CRB_EQ_W+:CRB_EQ_W];
      wire [ERR_W-1:0] det_v_now = {det_y_now[CRB_EQ_W-1], det_y_now} - {det_d_now[CRB_EQ_W-1], det_d_now};
      wire [ERR_W-1:0] det_v_before = {det_y_before[CRB_EQ_W-1], det_y_before} -
          {det_d_before[CRB_EQ_W-1], det_d_before};
      wire [STEP_W-1:0] det_step = {det_v_now[ERR_W-1], det_v_now} - {det_v_before[ERR_W-1], det_v_before};
      wire [STEP_W-1:0] det_step_abs = det_step[STEP_W-1] ? -det_step : det_step;
      wire det_step_big = |det_step_abs[STEP_W-1:TERM_W];

      always @(posedge clk) begin
        det_swing_s1[lane*TERM_W+:TERM_W] <= det_step_big ? {TERM_W{1'b1}} : det_step_abs[TERM_W-1:0];
        det_level_s1[lane*TERM_W+:TERM_W] <= det_d_now[CRB_EQ_W-1] ? -det_d_now : det_d_now;
      end
    end
  endgenerate

  reg [4*TERM_PAIR_W-1:0] det_swing_pair_s2;
  reg [4*TERM_PAIR_W-1:0] det_level_pair_s2;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 2) begin : g_swing_pair
      always @(posedge clk) begin
        det_swing_pair_s2[(lane/2)*TERM_PAIR_W+:TERM_PAIR_W] <=
            {1'b0, det_swing_s1[lane*TERM_W+:TERM_W]} + {1'b0, det_swing_s1[(lane+1)*TERM_W+:TERM_W]};
      end

      always @(posedge clk) begin
        det_level_pair_s2[(lane/2)*TERM_PAIR_W+:TERM_PAIR_W] <=
            {1'b0, det_level_s1[lane*TERM_W+:TERM_W]} + {1'b0, det_level_s1[(lane+1)*TERM_W+:TERM_W]};
      end
    end
  endgenerate

  function [CRB_TR_SUM_W-1:0] widen_term;
    input [TERM_PAIR_W-1:0] pair;
    begin
      widen_term = {{(CRB_TR_SUM_W - TERM_PAIR_W) {1'b0}}, pair};
    end
  endfunction

  always @(posedge clk) begin
    det_swing <= widen_term(det_swing_pair_s2[0+:TERM_PAIR_W]) +
        widen_term(det_swing_pair_s2[TERM_PAIR_W+:TERM_PAIR_W]) +
        widen_term(det_swing_pair_s2[2*TERM_PAIR_W+:TERM_PAIR_W]) +
        widen_term(det_swing_pair_s2[3*TERM_PAIR_W+:TERM_PAIR_W]);
  end

  always @(posedge clk) begin
    det_level <= widen_term(det_level_pair_s2[0+:TERM_PAIR_W]) +
        widen_term(det_level_pair_s2[TERM_PAIR_W+:TERM_PAIR_W]) +
        widen_term(det_level_pair_s2[2*TERM_PAIR_W+:TERM_PAIR_W]) +
        widen_term(det_level_pair_s2[3*TERM_PAIR_W+:TERM_PAIR_W]);
  end

  // The fault flag of a beat travels to its sums.
  reg [MM_STAGES-1:0] det_mm_valid_q;
  reg [MM_STAGES-1:0] det_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_mm_valid_q <= {MM_STAGES{1'b0}};
      det_fault_q <= {MM_STAGES{1'b0}};
    end else begin
      det_mm_valid_q <= {det_mm_valid_q[MM_STAGES-2:0], fdts_valid};
      det_fault_q <= {det_fault_q[MM_STAGES-2:0], fdts_valid & fdts_fault};
    end
  end

  assign det_mm_valid = det_mm_valid_q[MM_STAGES-1];
  assign det_flagged  = det_fault_q[MM_STAGES-1];

endmodule
