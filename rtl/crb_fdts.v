// Depth-2 signal-space FDTS/DF tentative detector with lookahead over the prior decisions.
module crb_fdts (
    clk,
    rst_n,
    eq_data,
    eq_sb,
    regs_target,
    regs_fdts_trit,
    regs_fdts_base,
    regs_fdts_fb,
    regs_fdts_code,
    regs_fdts_ctx,
    fdts_dec,
    fdts_ideal,
    fdts_err,
    fdts_eq,
    fdts_sb
);

  `include "crb_defs.vh"

  // LANES must be at least 2, so the lookahead samples span one beat
  parameter LANES = CRB_LANES;

  localparam PROD_W = CRB_EQ_W + CRB_TARGET_W;
  localparam U_W = PROD_W + 1;  // three products, each at most 2**(PROD_W-2)
  localparam LOOKAHEAD = 2;  // samples past the decided symbol
  localparam PRIOR_W = CRB_FDTS_FB_TAPS;
  localparam PATTERNS = 1 << CRB_TARGET_TAPS;  // ideal sample per decision pattern
  localparam OFFSET_W = CRB_FDTS_PLANES * CRB_FDTS_CTX * CRB_FDTS_CMP_W;

  input wire clk;
  input wire rst_n;
  input wire [LANES*CRB_EQ_W-1:0] eq_data;
  input wire [CRB_SB_W-1:0] eq_sb;
  input wire [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] regs_target;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] regs_fdts_trit;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] regs_fdts_base;
  input wire [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] regs_fdts_fb;
  input wire [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] regs_fdts_code;
  input wire [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] regs_fdts_ctx;
  output wire [LANES-1:0] fdts_dec;
  output wire [LANES*CRB_EQ_W-1:0] fdts_ideal;
  output wire [LANES*CRB_ERR_W-1:0] fdts_err;
  output wire [LANES*CRB_EQ_W-1:0] fdts_eq;
  output wire [CRB_SB_W-1:0] fdts_sb;

  genvar lane;
  genvar pattern;

  wire [CRB_TARGET_W-1:0] fdts_f0 = regs_target[0*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] fdts_f1 = regs_target[1*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] fdts_f2 = regs_target[2*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] fdts_f3 = regs_target[3*CRB_TARGET_W+:CRB_TARGET_W];

  // SIDEBAND AND SAMPLE DELAY
  reg [CRB_SB_W-1:0] fdts_sb_s1;
  reg [CRB_SB_W-1:0] fdts_sb_s2;
  reg [CRB_SB_W-1:0] fdts_sb_s3;
  reg [CRB_SB_W-1:0] fdts_sb_s4;
  reg [CRB_SB_W-1:0] fdts_sb_s5;
  reg [CRB_SB_W-1:0] fdts_sb_s6;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s1;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s2;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s3;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s4;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s5;
  reg [LANES*CRB_EQ_W-1:0] fdts_eq_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdts_sb_s1 <= {CRB_SB_W{1'b0}};
      fdts_sb_s2 <= {CRB_SB_W{1'b0}};
      fdts_sb_s3 <= {CRB_SB_W{1'b0}};
      fdts_sb_s4 <= {CRB_SB_W{1'b0}};
      fdts_sb_s5 <= {CRB_SB_W{1'b0}};
      fdts_sb_s6 <= {CRB_SB_W{1'b0}};
    end else begin
      fdts_sb_s1 <= eq_sb;
      fdts_sb_s2 <= fdts_sb_s1;
      fdts_sb_s3 <= fdts_sb_s2;
      fdts_sb_s4 <= fdts_sb_s3;
      fdts_sb_s5 <= fdts_sb_s4;
      fdts_sb_s6 <= fdts_sb_s5;
    end
  end

  always @(posedge clk) begin
    fdts_eq_s1 <= eq_data;
    fdts_eq_s2 <= fdts_eq_s1;
    fdts_eq_s3 <= fdts_eq_s2;
    fdts_eq_s4 <= fdts_eq_s3;
    fdts_eq_s5 <= fdts_eq_s4;
    fdts_eq_s6 <= fdts_eq_s5;
  end

  // SHARED MULTIPLIES
  reg [LANES*PROD_W-1:0] fdts_p0_s1;
  reg [LANES*PROD_W-1:0] fdts_p1_s1;
  reg [LANES*PROD_W-1:0] fdts_p2_s1;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mul
      wire [CRB_EQ_W-1:0] fdts_y = eq_data[lane*CRB_EQ_W+:CRB_EQ_W];

      always @(posedge clk) begin
        fdts_p0_s1[lane*PROD_W+:PROD_W] <= $signed(fdts_y) * $signed(fdts_f0);
        fdts_p1_s1[lane*PROD_W+:PROD_W] <= $signed(fdts_y) * $signed(fdts_f1);
        fdts_p2_s1[lane*PROD_W+:PROD_W] <= $signed(fdts_y) * $signed(fdts_f2);
      end
    end
  endgenerate

  // COMMON TERMS
  // The beat's own products are summed in stage 2, and the last two lanes add
  // the next beat's first products a clock later, in front of their plane
  // differences. Window position k holds the products of sample k, and past
  // the last lane those of the next beat.
  localparam OWN_PAD_W = LOOKAHEAD * PROD_W;

  wire [(LANES+LOOKAHEAD-0)*PROD_W-1:0] fdts_own0 = {{OWN_PAD_W{1'b0}}, fdts_p0_s1};
  wire [(LANES+LOOKAHEAD-1)*PROD_W-1:0] fdts_own1 = {
    {OWN_PAD_W{1'b0}}, fdts_p1_s1[LANES*PROD_W-1:1*PROD_W]
  };
  wire [(LANES+LOOKAHEAD-2)*PROD_W-1:0] fdts_own2 = fdts_p2_s1 >> (2 * PROD_W);
  wire [(LANES+LOOKAHEAD-1)*PROD_W-1:0] fdts_next0 = {
    fdts_p0_s1[LOOKAHEAD*PROD_W-1:0], {(LANES - 1) * PROD_W{1'b0}}
  };
  wire [(LANES+LOOKAHEAD-1)*PROD_W-1:0] fdts_next1 = {
    fdts_p1_s1[LOOKAHEAD*PROD_W-1:0], {(LANES - 1) * PROD_W{1'b0}}
  };
  wire [(LANES+LOOKAHEAD-2)*PROD_W-1:0] fdts_next2 = fdts_p2_s1 << ((LANES - 2) * PROD_W);
  reg [LANES*U_W-1:0] fdts_u0_s2;
  reg [LANES*U_W-1:0] fdts_u1_s2;
  reg [LANES*U_W-1:0] fdts_u2_s2;
  wire [LANES*U_W-1:0] fdts_u0_lane;
  wire [LANES*U_W-1:0] fdts_u1_lane;
  wire [LANES*U_W-1:0] fdts_u2_lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_common
      wire [PROD_W-1:0] fdts_own_f0_y0 = fdts_own0[(lane+0)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_own_f0_y1 = fdts_own0[(lane+1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_own_f0_y2 = fdts_own0[(lane+2)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_own_f1_y1 = fdts_own1[(lane+1-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_own_f1_y2 = fdts_own1[(lane+2-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_own_f2_y2 = fdts_own2[(lane+2-2)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_next_f0_y1 = fdts_next0[(lane+1-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_next_f0_y2 = fdts_next0[(lane+2-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_next_f1_y1 = fdts_next1[(lane+1-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_next_f1_y2 = fdts_next1[(lane+2-1)*PROD_W+:PROD_W];
      wire [PROD_W-1:0] fdts_next_f2_y2 = fdts_next2[(lane+2-2)*PROD_W+:PROD_W];

      wire [U_W-1:0] fdts_own_f0_y0_ext = {
        {(U_W - PROD_W) {fdts_own_f0_y0[PROD_W-1]}}, fdts_own_f0_y0
      };
      wire [U_W-1:0] fdts_own_f0_y1_ext = {
        {(U_W - PROD_W) {fdts_own_f0_y1[PROD_W-1]}}, fdts_own_f0_y1
      };
      wire [U_W-1:0] fdts_own_f0_y2_ext = {
        {(U_W - PROD_W) {fdts_own_f0_y2[PROD_W-1]}}, fdts_own_f0_y2
      };
      wire [U_W-1:0] fdts_own_f1_y1_ext = {
        {(U_W - PROD_W) {fdts_own_f1_y1[PROD_W-1]}}, fdts_own_f1_y1
      };
      wire [U_W-1:0] fdts_own_f1_y2_ext = {
        {(U_W - PROD_W) {fdts_own_f1_y2[PROD_W-1]}}, fdts_own_f1_y2
      };
      wire [U_W-1:0] fdts_own_f2_y2_ext = {
        {(U_W - PROD_W) {fdts_own_f2_y2[PROD_W-1]}}, fdts_own_f2_y2
      };
      wire [U_W-1:0] fdts_next_f0_y1_ext = {
        {(U_W - PROD_W) {fdts_next_f0_y1[PROD_W-1]}}, fdts_next_f0_y1
      };
      wire [U_W-1:0] fdts_next_f0_y2_ext = {
        {(U_W - PROD_W) {fdts_next_f0_y2[PROD_W-1]}}, fdts_next_f0_y2
      };
      wire [U_W-1:0] fdts_next_f1_y1_ext = {
        {(U_W - PROD_W) {fdts_next_f1_y1[PROD_W-1]}}, fdts_next_f1_y1
      };
      wire [U_W-1:0] fdts_next_f1_y2_ext = {
        {(U_W - PROD_W) {fdts_next_f1_y2[PROD_W-1]}}, fdts_next_f1_y2
      };
      wire [U_W-1:0] fdts_next_f2_y2_ext = {
        {(U_W - PROD_W) {fdts_next_f2_y2[PROD_W-1]}}, fdts_next_f2_y2
      };

      always @(posedge clk) begin
        fdts_u0_s2[lane*U_W+:U_W] <= fdts_own_f0_y0_ext + fdts_own_f1_y1_ext + fdts_own_f2_y2_ext;
        fdts_u1_s2[lane*U_W+:U_W] <= fdts_own_f0_y1_ext + fdts_own_f1_y2_ext;
        fdts_u2_s2[lane*U_W+:U_W] <= fdts_own_f0_y2_ext;
      end

      // The next-beat terms are zero for all but the last two lanes.
      assign fdts_u0_lane[lane*U_W+:U_W] = fdts_u0_s2[lane*U_W+:U_W] + fdts_next_f1_y1_ext +
                                           fdts_next_f2_y2_ext;
      assign fdts_u1_lane[lane*U_W+:U_W] = fdts_u1_s2[lane*U_W+:U_W] + fdts_next_f0_y1_ext +
                                           fdts_next_f1_y2_ext;
      assign fdts_u2_lane[lane*U_W+:U_W] = fdts_u2_s2[lane*U_W+:U_W] + fdts_next_f0_y2_ext;
    end
  endgenerate

  // CONTEXT OFFSETS
  wire [OFFSET_W-1:0] fdts_offset;
  reg  [OFFSET_W-1:0] fdts_offset_q;

  crb_fdts_ctx_offset u_ctx_offset (
      .regs_fdts_fb(regs_fdts_fb),
      .fdts_offset (fdts_offset)
  );

  always @(posedge clk) begin
    fdts_offset_q <= fdts_offset;
  end

  // CLASSIFIERS
  // Each lane registers its plane differences inside, so its conditional
  // decisions belong to stage 3.
  wire [LANES*CRB_FDTS_CTX-1:0] fdts_cond_s3;
  reg  [LANES*CRB_FDTS_CTX-1:0] fdts_cond_s4;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      crb_fdts_lane #(
          .SAMPLE_W(CRB_EQ_W)
      ) u_lane (
          .clk           (clk),
          .fdts_u0       (fdts_u0_lane[lane*U_W+:U_W]),
          .fdts_u1       (fdts_u1_lane[lane*U_W+:U_W]),
          .fdts_u2       (fdts_u2_lane[lane*U_W+:U_W]),
          .fdts_offset   (fdts_offset_q),
          .regs_fdts_trit(regs_fdts_trit),
          .regs_fdts_base(regs_fdts_base),
          .regs_fdts_code(regs_fdts_code),
          .regs_fdts_ctx (regs_fdts_ctx),
          .fdts_cond     (fdts_cond_s3[lane*CRB_FDTS_CTX+:CRB_FDTS_CTX])
      );
    end
  endgenerate

  always @(posedge clk) begin
    fdts_cond_s4 <= fdts_cond_s3;
  end

  // SELECTION CHAIN
  // A start-of-sector beat seeds the chain with -1 priors.
  reg  [PRIOR_W-1:0] fdts_last_q;
  wire [PRIOR_W-1:0] fdts_seed = fdts_sb_s4[CRB_SB_SOS] ? {PRIOR_W{1'b0}} : fdts_last_q;
  wire [PRIOR_W-1:0] fdts_last;
  wire [  LANES-1:0] fdts_chain_dec;
  reg  [  LANES-1:0] fdts_dec_s5;
  reg  [PRIOR_W-1:0] fdts_seed_s5;

  crb_fdts_chain #(
      .LANES(LANES)
  ) u_chain (
      .fdts_cond(fdts_cond_s4),
      .fdts_seed(fdts_seed),
      .fdts_dec (fdts_chain_dec),
      .fdts_last(fdts_last)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fdts_last_q <= {PRIOR_W{1'b0}};
    end else begin
      fdts_last_q <= fdts_last;
    end
  end

  always @(posedge clk) begin
    fdts_dec_s5  <= fdts_chain_dec;
    fdts_seed_s5 <= fdts_seed;
  end

  // IDEAL SAMPLE TABLE
  // Pattern bit k is x(n-k). The sum wraps to the sample width, which holds
  // every target in range.
  reg [PATTERNS*CRB_EQ_W-1:0] fdts_ideal_table_q;

  generate
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin : g_pattern
      localparam [CRB_TARGET_TAPS-1:0] SIGNS = pattern;

      wire [CRB_EQ_W-1:0] fdts_sum = (SIGNS[0] ? fdts_f0 : -fdts_f0) +
                                     (SIGNS[1] ? fdts_f1 : -fdts_f1) +
                                     (SIGNS[2] ? fdts_f2 : -fdts_f2) +
                                     (SIGNS[3] ? fdts_f3 : -fdts_f3);

      always @(posedge clk) begin
        fdts_ideal_table_q[pattern*CRB_EQ_W+:CRB_EQ_W] <= fdts_sum;
      end
    end
  endgenerate

  // IDEAL AND ERROR
  // oldest decision at bit 0
  wire [LANES+PRIOR_W-1:0] fdts_history = {
    fdts_dec_s5, fdts_seed_s5[0], fdts_seed_s5[1], fdts_seed_s5[2]
  };
  reg [LANES-1:0] fdts_dec_s6;
  reg [LANES*CRB_EQ_W-1:0] fdts_ideal_s6;
  reg [LANES*CRB_ERR_W-1:0] fdts_err_s6;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ideal
      wire [CRB_TARGET_TAPS-1:0] fdts_pattern = {
        fdts_history[lane+0], fdts_history[lane+1], fdts_history[lane+2], fdts_history[lane+3]
      };
      wire [CRB_EQ_W-1:0] fdts_lane_ideal = fdts_ideal_table_q[fdts_pattern*CRB_EQ_W+:CRB_EQ_W];
      wire [CRB_EQ_W-1:0] fdts_y = fdts_eq_s5[lane*CRB_EQ_W+:CRB_EQ_W];
      wire [CRB_ERR_W-1:0] fdts_lane_err = {fdts_y[CRB_EQ_W-1], fdts_y} -
                                           {fdts_lane_ideal[CRB_EQ_W-1], fdts_lane_ideal};

      always @(posedge clk) begin
        fdts_ideal_s6[lane*CRB_EQ_W+:CRB_EQ_W] <= fdts_lane_ideal;
        fdts_err_s6[lane*CRB_ERR_W+:CRB_ERR_W] <= fdts_lane_err;
      end
    end
  endgenerate

  always @(posedge clk) begin
    fdts_dec_s6 <= fdts_dec_s5;
  end

  // OUTPUTS
  assign fdts_dec   = fdts_dec_s6;
  assign fdts_ideal = fdts_ideal_s6;
  assign fdts_err   = fdts_err_s6;
  assign fdts_eq    = fdts_eq_s6;
  assign fdts_sb    = fdts_sb_s6;

endmodule
