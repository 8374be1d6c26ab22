// Per-plane context offsets from the feedback coefficients, saturated for the compares.
module crb_fdts_ctx_offset (
    regs_fdts_fb,
    fdts_offset
);

  `include "crb_defs.vh"

  localparam SUM_W = CRB_FDTS_FB_W + 2;  // three signed terms

  localparam [CRB_FDTS_CMP_W-1:0] CMP_MAX = {1'b0, {(CRB_FDTS_CMP_W - 1) {1'b1}}};
  localparam [CRB_FDTS_CMP_W-1:0] CMP_MIN = {1'b1, {(CRB_FDTS_CMP_W - 1) {1'b0}}};

  input wire [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] regs_fdts_fb;
  output wire [CRB_FDTS_PLANES*CRB_FDTS_CTX*CRB_FDTS_CMP_W-1:0] fdts_offset;

  genvar plane;
  genvar ctx;

  generate
    for (plane = 0; plane < CRB_FDTS_PLANES; plane = plane + 1) begin : g_plane
      wire [CRB_FDTS_FB_W-1:0] fdts_fb0 = regs_fdts_fb[(plane*CRB_FDTS_FB_TAPS+0)*CRB_FDTS_FB_W+:CRB_FDTS_FB_W];
      wire [CRB_FDTS_FB_W-1:0] fdts_fb1 = regs_fdts_fb[(plane*CRB_FDTS_FB_TAPS+1)*CRB_FDTS_FB_W+:CRB_FDTS_FB_W];
      wire [CRB_FDTS_FB_W-1:0] fdts_fb2 = regs_fdts_fb[(plane*CRB_FDTS_FB_TAPS+2)*CRB_FDTS_FB_W+:CRB_FDTS_FB_W];
      wire [SUM_W-1:0] fdts_fb0_ext = {
        {(SUM_W - CRB_FDTS_FB_W) {fdts_fb0[CRB_FDTS_FB_W-1]}}, fdts_fb0
      };
      wire [SUM_W-1:0] fdts_fb1_ext = {
        {(SUM_W - CRB_FDTS_FB_W) {fdts_fb1[CRB_FDTS_FB_W-1]}}, fdts_fb1
      };
      wire [SUM_W-1:0] fdts_fb2_ext = {
        {(SUM_W - CRB_FDTS_FB_W) {fdts_fb2[CRB_FDTS_FB_W-1]}}, fdts_fb2
      };

      // SHARED SUMS
      // Contexts k and 7-k give sums of opposite sign, so the four sums
      // with x(n-1) = +1 are formed once and the other four negate them.
      // Each is negated at full width and saturated on its own, because
      // the saturation limits are not symmetric.
      wire [SUM_W-1:0] fdts_pair_sum = fdts_fb1_ext + fdts_fb2_ext;
      wire [SUM_W-1:0] fdts_pair_diff = fdts_fb1_ext - fdts_fb2_ext;
      wire [4*SUM_W-1:0] fdts_half = {
        fdts_fb0_ext - fdts_pair_diff,  // x(n-2) = -1, x(n-3) = +1
        fdts_fb0_ext + fdts_pair_diff,  // x(n-2) = +1, x(n-3) = -1
        fdts_fb0_ext - fdts_pair_sum,   // both -1
        fdts_fb0_ext + fdts_pair_sum    // both +1
      };

      // ctx bit k set means the prior decision is +1
      for (ctx = 0; ctx < CRB_FDTS_CTX; ctx = ctx + 1) begin : g_ctx
        localparam [CRB_FDTS_FB_TAPS-1:0] PRIOR = ctx;
        localparam [CRB_FDTS_FB_TAPS-1:0] OWN = PRIOR[0] ? PRIOR : ~PRIOR;
        localparam HALF = (OWN[1] == OWN[2]) ? (OWN[1] ? 0 : 1) : (OWN[1] ? 2 : 3);

        wire [SUM_W-1:0] fdts_own_sum = fdts_half[HALF*SUM_W+:SUM_W];
        wire [SUM_W-1:0] fdts_sum = PRIOR[0] ? fdts_own_sum : -fdts_own_sum;
        wire fdts_in_range = (fdts_sum[SUM_W-1:CRB_FDTS_CMP_W-1] == {(SUM_W - CRB_FDTS_CMP_W + 1) {1'b0}}) ||
                             (fdts_sum[SUM_W-1:CRB_FDTS_CMP_W-1] == {(SUM_W - CRB_FDTS_CMP_W + 1) {1'b1}});

        assign fdts_offset[(plane*CRB_FDTS_CTX+ctx)*CRB_FDTS_CMP_W+:CRB_FDTS_CMP_W] =
            fdts_in_range ? fdts_sum[CRB_FDTS_CMP_W-1:0] :
            fdts_sum[SUM_W-1] ? CMP_MIN : CMP_MAX;
      end
    end
  endgenerate

endmodule
