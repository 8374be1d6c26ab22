// Plane classifier and AND/OR mapper of one lane, one conditional decision per context.
module crb_fdts_lane (
    clk,
    fdts_u0,
    fdts_u1,
    fdts_u2,
    fdts_offset,
    regs_fdts_trit,
    regs_fdts_base,
    regs_fdts_code,
    regs_fdts_ctx,
    fdts_cond
);

  `include "crb_defs.vh"

  parameter SAMPLE_W = CRB_EQ_W;

  localparam PROD_W = SAMPLE_W + CRB_TARGET_W;
  localparam U_W = PROD_W + 1;  // three products, each at most 2**(PROD_W-2)
  localparam DOT_W = U_W + 1;  // |u0|+|u1|+|u2| stays under 2**(U_W)
  localparam DIFF_W = ((DOT_W + 2 > CRB_FDTS_BASE_W) ? DOT_W + 2 : CRB_FDTS_BASE_W) + 1;
  localparam SAT_W = CRB_FDTS_CMP_W + 1;
  localparam TRIT_FIELD_W = 2;
  localparam CODE_FIELD_W = 2;

  localparam [TRIT_FIELD_W-1:0] TRIT_PLUS = 2'b01;
  localparam [TRIT_FIELD_W-1:0] TRIT_MINUS = 2'b11;
  localparam [CODE_FIELD_W-1:0] CODE_SET = 2'b01;
  localparam [CODE_FIELD_W-1:0] CODE_CLEAR = 2'b10;

  localparam [SAT_W-1:0] SAT_MAX = {1'b0, {(SAT_W - 1) {1'b1}}};
  localparam [SAT_W-1:0] SAT_MIN = {1'b1, {(SAT_W - 1) {1'b0}}};

  input wire clk;
  input wire [U_W-1:0] fdts_u0;
  input wire [U_W-1:0] fdts_u1;
  input wire [U_W-1:0] fdts_u2;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_CTX*CRB_FDTS_CMP_W-1:0] fdts_offset;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] regs_fdts_trit;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] regs_fdts_base;
  input wire [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] regs_fdts_code;
  input wire [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] regs_fdts_ctx;
  output wire [CRB_FDTS_CTX-1:0] fdts_cond;

  wire [DOT_W-1:0] fdts_u0_ext = {{(DOT_W - U_W) {fdts_u0[U_W-1]}}, fdts_u0};
  wire [DOT_W-1:0] fdts_u1_ext = {{(DOT_W - U_W) {fdts_u1[U_W-1]}}, fdts_u1};
  wire [DOT_W-1:0] fdts_u2_ext = {{(DOT_W - U_W) {fdts_u2[U_W-1]}}, fdts_u2};

  // plane outputs, context-major
  wire [CRB_FDTS_CTX*CRB_FDTS_PLANES-1:0] fdts_plane_hit;

  genvar plane;
  genvar ctx;
  genvar term;

  // PLANES
  generate
    for (plane = 0; plane < CRB_FDTS_PLANES; plane = plane + 1) begin : g_plane
      wire [TRIT_FIELD_W-1:0] fdts_trit0 = regs_fdts_trit[plane*CRB_FDTS_TRIT_W+0*TRIT_FIELD_W+:TRIT_FIELD_W];
      wire [TRIT_FIELD_W-1:0] fdts_trit1 = regs_fdts_trit[plane*CRB_FDTS_TRIT_W+1*TRIT_FIELD_W+:TRIT_FIELD_W];
      wire [TRIT_FIELD_W-1:0] fdts_trit2 = regs_fdts_trit[plane*CRB_FDTS_TRIT_W+2*TRIT_FIELD_W+:TRIT_FIELD_W];
      wire [CRB_FDTS_BASE_W-1:0] fdts_base = regs_fdts_base[plane*CRB_FDTS_BASE_W+:CRB_FDTS_BASE_W];

      wire [DOT_W-1:0] fdts_term0 = (fdts_trit0 == TRIT_PLUS) ? fdts_u0_ext :
                                    (fdts_trit0 == TRIT_MINUS) ? -fdts_u0_ext : {DOT_W{1'b0}};
      wire [DOT_W-1:0] fdts_term1 = (fdts_trit1 == TRIT_PLUS) ? fdts_u1_ext :
                                    (fdts_trit1 == TRIT_MINUS) ? -fdts_u1_ext : {DOT_W{1'b0}};
      wire [DOT_W-1:0] fdts_term2 = (fdts_trit2 == TRIT_PLUS) ? fdts_u2_ext :
                                    (fdts_trit2 == TRIT_MINUS) ? -fdts_u2_ext : {DOT_W{1'b0}};
      wire [DOT_W-1:0] fdts_dot = fdts_term0 + fdts_term1 + fdts_term2;

      // exact difference in quarter units
      wire [DIFF_W-1:0] fdts_diff = {{(DIFF_W - DOT_W - 2) {fdts_dot[DOT_W-1]}}, fdts_dot, 2'b00} -
                                    {{(DIFF_W - CRB_FDTS_BASE_W) {fdts_base[CRB_FDTS_BASE_W-1]}}, fdts_base};

      // The exact difference is registered, so the adds and the narrowing
      // with its compares fall in separate clocks.
      reg [DIFF_W-1:0] fdts_diff_s3;

      always @(posedge clk) begin
        fdts_diff_s3 <= fdts_diff;
      end

      // narrow with saturation
      wire fdts_diff_in_range = (fdts_diff_s3[DIFF_W-1:SAT_W-1] == {(DIFF_W - SAT_W + 1) {1'b0}}) ||
                                (fdts_diff_s3[DIFF_W-1:SAT_W-1] == {(DIFF_W - SAT_W + 1) {1'b1}});
      wire [SAT_W-1:0] fdts_diff_sat = fdts_diff_in_range ? fdts_diff_s3[SAT_W-1:0] :
                                       fdts_diff_s3[DIFF_W-1] ? SAT_MIN : SAT_MAX;

      // context compares, tie fires the plane
      for (ctx = 0; ctx < CRB_FDTS_CTX; ctx = ctx + 1) begin : g_ctx
        wire [CRB_FDTS_CMP_W-1:0] fdts_ctx_offset =
            fdts_offset[(plane*CRB_FDTS_CTX+ctx)*CRB_FDTS_CMP_W+:CRB_FDTS_CMP_W];
        wire [SAT_W-1:0] fdts_offset_ext = {fdts_ctx_offset[CRB_FDTS_CMP_W-1], fdts_ctx_offset};
        wire fdts_fires = $signed(fdts_diff_sat) >= $signed(fdts_offset_ext);

        assign fdts_plane_hit[ctx*CRB_FDTS_PLANES+plane] = fdts_fires;
      end
    end
  endgenerate

  // MAPPER
  generate
    for (ctx = 0; ctx < CRB_FDTS_CTX; ctx = ctx + 1) begin : g_map
      wire [CRB_FDTS_PLANES-1:0] fdts_hit = fdts_plane_hit[ctx*CRB_FDTS_PLANES+:CRB_FDTS_PLANES];
      wire [ CRB_FDTS_TERMS-1:0] fdts_term_true;

      for (term = 0; term < CRB_FDTS_TERMS; term = term + 1) begin : g_term
        wire [CRB_FDTS_CODE_W-1:0] fdts_code = regs_fdts_code[term*CRB_FDTS_CODE_W+:CRB_FDTS_CODE_W];
        wire [CRB_FDTS_PLANES-1:0] fdts_need_set;
        wire [CRB_FDTS_PLANES-1:0] fdts_need_clear;

        for (plane = 0; plane < CRB_FDTS_PLANES; plane = plane + 1) begin : g_code
          wire [CODE_FIELD_W-1:0] fdts_field = fdts_code[plane*CODE_FIELD_W+:CODE_FIELD_W];
          assign fdts_need_set[plane]   = (fdts_field == CODE_SET);
          assign fdts_need_clear[plane] = (fdts_field == CODE_CLEAR);
        end

        assign fdts_term_true[term] = regs_fdts_ctx[term*CRB_FDTS_CTX+ctx] &&
                                 ((fdts_need_set & ~fdts_hit) == {CRB_FDTS_PLANES{1'b0}}) &&
                                 ((fdts_need_clear & fdts_hit) == {CRB_FDTS_PLANES{1'b0}});
      end

      assign fdts_cond[ctx] = |fdts_term_true;
    end
  endgenerate

endmodule
