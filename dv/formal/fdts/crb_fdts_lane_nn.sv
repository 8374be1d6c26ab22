// Proof harness: the lane classifier equals the nearest-neighbor search in every context.
module crb_fdts_lane_nn #(
    parameter int SAMPLE_W = 4
) (
    input logic                clk,
    input logic [SAMPLE_W-1:0] y0,   // y(n-2)
    input logic [SAMPLE_W-1:0] y1,   // y(n-1)
    input logic [SAMPLE_W-1:0] y2    // y(n)
);

  `include "crb_defs.vh"
  `include "fdts_table.vh"

  localparam int PROD_W = SAMPLE_W + CRB_TARGET_W;
  localparam int U_W = PROD_W + 1;

  // COMMON TERMS
  logic signed [CRB_TARGET_W-1:0] f0, f1, f2;
  assign f0 = FT_TARGET[0*CRB_TARGET_W+:CRB_TARGET_W];
  assign f1 = FT_TARGET[1*CRB_TARGET_W+:CRB_TARGET_W];
  assign f2 = FT_TARGET[2*CRB_TARGET_W+:CRB_TARGET_W];

  logic signed [U_W-1:0] u0, u1, u2;
  assign u0 = f0 * $signed(y0) + f1 * $signed(y1) + f2 * $signed(y2);
  assign u1 = f0 * $signed(y1) + f1 * $signed(y2);
  assign u2 = f0 * $signed(y2);

  // DESIGN UNDER PROOF
  logic [CRB_FDTS_PLANES*CRB_FDTS_CTX*CRB_FDTS_CMP_W-1:0] offset;
  logic [CRB_FDTS_CTX-1:0] cond;

  crb_fdts_ctx_offset u_ctx_offset (
      .regs_fdts_fb(FT_FB),
      .fdts_offset (offset)
  );

  crb_fdts_lane #(
      .SAMPLE_W(SAMPLE_W)
  ) u_lane (
      .clk           (clk),
      .fdts_u0       (u0),
      .fdts_u1       (u1),
      .fdts_u2       (u2),
      .fdts_offset   (offset),
      .regs_fdts_trit(FT_TRIT),
      .regs_fdts_base(FT_BASE),
      .regs_fdts_code(FT_CODE),
      .regs_fdts_ctx (FT_CTX),
      .fdts_cond     (cond)
  );

  // REFERENCE
  logic [CRB_FDTS_CTX-1:0] unique_point, nearest_class;
  logic [CRB_FDTS_CTX-1:0] unique_point_q, nearest_class_q;
  logic past_valid = 1'b0;

  crb_fdts_nearest #(
      .SAMPLE_W(SAMPLE_W)
  ) u_nearest (
      .y0           (y0),
      .y1           (y1),
      .y2           (y2),
      .target       (FT_TARGET),
      .valid_mask   (FT_VALID_MASK),
      .unique_point (unique_point),
      .nearest_class(nearest_class)
  );

  // The lane registers its plane differences, so its decisions answer the
  // samples of the previous step.
  always_ff @(posedge clk) begin
    past_valid      <= 1'b1;
    unique_point_q  <= unique_point;
    nearest_class_q <= nearest_class;
  end

  // PROPERTY
  always_comb begin
    if (past_valid) begin
      for (int ctx = 0; ctx < CRB_FDTS_CTX; ctx++) begin
        if (unique_point_q[ctx]) begin
          assert (cond[ctx] == nearest_class_q[ctx]);
        end
      end
    end
  end

endmodule
