// Ten-tap FIR equalizer over eight lanes of the continuous front-end stream, with adapted coefficients.
module crb_eq (
    clk,
    rst_n,
    sfe_data,
    sfe_sb,
    frc_beat_fault,
    regs_eq_coef,
    regs_eq_reload,
    regs_eq_target,
    regs_eq_lms,
    regs_alt_eq_lms,
    regs_eq_adapt_mask,
    regs_alt_eq_adapt_mask,
    regs_adapt_start,
    frc_freeze,
    fdts_err,
    fdts_sb,
    eq_data,
    eq_sb,
    eq_coef
);

  `include "crb_defs.vh"

  localparam COEF_BUS_W = CRB_FIR_TAPS * CRB_FIR_COEF_W;
  localparam TARGET_BUS_W = CRB_TARGET_TAPS * CRB_TARGET_W;
  localparam HISTORY = CRB_FIR_TAPS - 1;  // past samples each output needs
  localparam WINDOW = CRB_LANES + HISTORY;
  localparam PROD_W = CRB_FE_W + CRB_FIR_COEF_W;
  localparam PAIRS = CRB_FIR_TAPS / 2;
  localparam PAIR_W = PROD_W + 1;
  localparam SUM_W = PROD_W + 4;
  localparam SCALED_W = SUM_W - CRB_FIR_FRAC;

  localparam [SUM_W-1:0] ROUND_HALF = 1 << (CRB_FIR_FRAC - 1);
  localparam [CRB_EQ_W-1:0] EQ_MAX = {1'b0, {(CRB_EQ_W - 1) {1'b1}}};
  localparam [CRB_EQ_W-1:0] EQ_MIN = {1'b1, {(CRB_EQ_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [CRB_FE_BUS_W-1:0] sfe_data;
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire frc_beat_fault;
  input wire [COEF_BUS_W-1:0] regs_eq_coef;
  input wire regs_eq_reload;
  // The target acts through the detector's error only.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [TARGET_BUS_W-1:0] regs_eq_target;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  input wire [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  input wire [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  input wire [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  input wire [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  input wire [CRB_FREEZE_W-1:0] frc_freeze;
  input wire [CRB_ERR_BUS_W-1:0] fdts_err;
  input wire [CRB_SB_W-1:0] fdts_sb;
  output wire [CRB_EQ_BUS_W-1:0] eq_data;
  output wire [CRB_SB_W-1:0] eq_sb;
  output wire [COEF_BUS_W-1:0] eq_coef;

  genvar lane;
  genvar tap;
  genvar pair;

  // SIDEBAND
  // The beat fault joins the sideband here and travels with the beat.
  reg  [CRB_SB_W-1:0] eq_sb_s1;
  reg  [CRB_SB_W-1:0] eq_sb_s2;
  reg  [CRB_SB_W-1:0] eq_sb_s3;
  reg  [CRB_SB_W-1:0] eq_sb_s4;
  wire [CRB_SB_W-1:0] eq_fault_mask = {{(CRB_SB_W - 1) {1'b0}}, frc_beat_fault} << CRB_SB_FAULT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_sb_s1 <= {CRB_SB_W{1'b0}};
      eq_sb_s2 <= {CRB_SB_W{1'b0}};
      eq_sb_s3 <= {CRB_SB_W{1'b0}};
      eq_sb_s4 <= {CRB_SB_W{1'b0}};
    end else begin
      eq_sb_s1 <= sfe_sb | eq_fault_mask;
      eq_sb_s2 <= eq_sb_s1;
      eq_sb_s3 <= eq_sb_s2;
      eq_sb_s4 <= eq_sb_s3;
    end
  end

  assign eq_sb = eq_sb_s4;

  // COEFFICIENTS
  wire [COEF_BUS_W-1:0] eq_beat_coef;

  crb_eq_lms u_lms (
      .clk(clk),
      .rst_n(rst_n),
      .sfe_data(sfe_data),
      .sfe_sb(sfe_sb),
      .regs_eq_coef(regs_eq_coef),
      .regs_eq_reload(regs_eq_reload),
      .regs_eq_lms(regs_eq_lms),
      .regs_alt_eq_lms(regs_alt_eq_lms),
      .regs_eq_adapt_mask(regs_eq_adapt_mask),
      .regs_alt_eq_adapt_mask(regs_alt_eq_adapt_mask),
      .regs_adapt_start(regs_adapt_start),
      .frc_freeze(frc_freeze),
      .fdts_err(fdts_err),
      .fdts_sb(fdts_sb),
      .eq_beat_coef(eq_beat_coef),
      .eq_coef(eq_coef)
  );

  // SAMPLE HISTORY
  // Reset keeps the stream defined from the first beat after reset.
  reg [CRB_FE_BUS_W-1:0] eq_prev_q;
  reg [CRB_FE_W-1:0] eq_prev2_q;  // last lane of the beat before

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_prev_q  <= {CRB_FE_BUS_W{1'b0}};
      eq_prev2_q <= {CRB_FE_W{1'b0}};
    end else begin
      eq_prev_q  <= sfe_data;
      eq_prev2_q <= eq_prev_q[(CRB_LANES-1)*CRB_FE_W+:CRB_FE_W];
    end
  end

  // Window position HISTORY + j holds lane j of the current beat.
  wire [WINDOW*CRB_FE_W-1:0] eq_window = {sfe_data, eq_prev_q, eq_prev2_q};

  // MULTIPLIES AND ADDER TREE
  reg [CRB_LANES*CRB_FIR_TAPS*PROD_W-1:0] eq_prod_s1;
  reg [CRB_LANES*PAIRS*PAIR_W-1:0] eq_pair_s2;
  reg [CRB_LANES*SUM_W-1:0] eq_low_s3;
  reg [CRB_LANES*SUM_W-1:0] eq_high_s3;
  reg [CRB_EQ_BUS_W-1:0] eq_data_s4;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_lane
      for (tap = 0; tap < CRB_FIR_TAPS; tap = tap + 1) begin : g_tap
        wire [CRB_FE_W-1:0] eq_x = eq_window[(HISTORY+lane-tap)*CRB_FE_W+:CRB_FE_W];
        wire [CRB_FIR_COEF_W-1:0] eq_c = eq_beat_coef[tap*CRB_FIR_COEF_W+:CRB_FIR_COEF_W];
        wire [PROD_W-1:0] eq_x_ext = {{(PROD_W - CRB_FE_W) {eq_x[CRB_FE_W-1]}}, eq_x};
        wire [PROD_W-1:0] eq_c_ext = {{(PROD_W - CRB_FIR_COEF_W) {eq_c[CRB_FIR_COEF_W-1]}}, eq_c};

        always @(posedge clk) begin
          eq_prod_s1[(lane*CRB_FIR_TAPS+tap)*PROD_W+:PROD_W] <=
              $unsigned($signed(eq_x_ext) * $signed(eq_c_ext));
        end
      end

      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
        wire [PROD_W-1:0] eq_even = eq_prod_s1[(lane*CRB_FIR_TAPS+2*pair)*PROD_W+:PROD_W];
        wire [PROD_W-1:0] eq_odd = eq_prod_s1[(lane*CRB_FIR_TAPS+2*pair+1)*PROD_W+:PROD_W];

        always @(posedge clk) begin
          eq_pair_s2[(lane*PAIRS+pair)*PAIR_W+:PAIR_W] <= {eq_even[PROD_W-1], eq_even} +
                                                          {eq_odd[PROD_W-1], eq_odd};
        end
      end

      wire [PAIR_W-1:0] eq_pair0 = eq_pair_s2[(lane*PAIRS+0)*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] eq_pair1 = eq_pair_s2[(lane*PAIRS+1)*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] eq_pair2 = eq_pair_s2[(lane*PAIRS+2)*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] eq_pair3 = eq_pair_s2[(lane*PAIRS+3)*PAIR_W+:PAIR_W];
      wire [PAIR_W-1:0] eq_pair4 = eq_pair_s2[(lane*PAIRS+4)*PAIR_W+:PAIR_W];
      wire [SUM_W-1:0] eq_low = {{(SUM_W - PAIR_W) {eq_pair0[PAIR_W-1]}}, eq_pair0} +
                                {{(SUM_W - PAIR_W) {eq_pair1[PAIR_W-1]}}, eq_pair1};
      wire [SUM_W-1:0] eq_high = {{(SUM_W - PAIR_W) {eq_pair2[PAIR_W-1]}}, eq_pair2} +
                                 {{(SUM_W - PAIR_W) {eq_pair3[PAIR_W-1]}}, eq_pair3} +
                                 {{(SUM_W - PAIR_W) {eq_pair4[PAIR_W-1]}}, eq_pair4} + ROUND_HALF;

      always @(posedge clk) begin
        eq_low_s3[lane*SUM_W+:SUM_W]  <= eq_low;
        eq_high_s3[lane*SUM_W+:SUM_W] <= eq_high;
      end

      // The fraction bits only carry into the rounded value.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] eq_sum = eq_low_s3[lane*SUM_W+:SUM_W] + eq_high_s3[lane*SUM_W+:SUM_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SCALED_W-1:0] eq_scaled = eq_sum[SUM_W-1:CRB_FIR_FRAC];
      wire eq_negative = eq_scaled[SCALED_W-1];
      wire eq_in_range = (eq_scaled[SCALED_W-1:CRB_EQ_W-1] == {(SCALED_W - CRB_EQ_W + 1) {1'b0}}) ||
                         (eq_scaled[SCALED_W-1:CRB_EQ_W-1] == {(SCALED_W - CRB_EQ_W + 1) {1'b1}});

      always @(posedge clk) begin
        eq_data_s4[lane*CRB_EQ_W+:CRB_EQ_W] <= eq_in_range ? eq_scaled[CRB_EQ_W-1:0] :
                                               eq_negative ? EQ_MIN : EQ_MAX;
      end
    end
  endgenerate

  assign eq_data = eq_data_s4;

endmodule
