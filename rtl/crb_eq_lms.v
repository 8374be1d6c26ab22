// Equalizer coefficient state with sign-error LMS adaptation on beat boundaries.
module crb_eq_lms (
    clk,
    rst_n,
    sfe_data,
    sfe_sb,
    regs_eq_coef,
    regs_eq_reload,
    regs_eq_lms,
    regs_alt_eq_lms,
    regs_eq_adapt_mask,
    regs_alt_eq_adapt_mask,
    regs_adapt_start,
    frc_freeze,
    fdts_err,
    fdts_sb,
    eq_beat_coef,
    eq_coef
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam COEF_BUS_W = CRB_FIR_TAPS * CRB_FIR_COEF_W;
  localparam HISTORY = CRB_FIR_TAPS - 1;
  localparam WINDOW = CRB_LANES + HISTORY;
  localparam DEPTH = CRB_LMS_ERR_DELAY + 1;  // whole beats held for the error
  localparam TERM_W = CRB_FE_W + 1;
  localparam GRAD_W = TERM_W + 3;
  localparam ACC_W = CRB_FIR_COEF_W + CRB_EQ_LMS_FRAC;
  localparam STEP_W = GRAD_W + CRB_EQ_LMS_SCALE;
  localparam FREEZE_DELAY = CRB_LMS_ERR_DELAY - 1;  // freeze to the error of its beat
  localparam ERR_BEAT_W = CRB_TR_SWITCH_W - 2;  // saturates past the last start symbol
  localparam SYMBOL_SHIFT = 3;
  localparam PENDING_W = 2;  // starts at least 8 clocks apart, 10 clocks to the error

  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam [PENDING_W-1:0] PENDING_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_FE_BUS_W-1:0] sfe_data;
  // Only the valid, start and replay bits of the beats are needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [COEF_BUS_W-1:0] regs_eq_coef;
  input wire regs_eq_reload;
  input wire [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  input wire [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  input wire [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  input wire [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  input wire [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  input wire [CRB_FREEZE_W-1:0] frc_freeze;
  input wire [CRB_ERR_BUS_W-1:0] fdts_err;
  input wire [CRB_SB_W-1:0] fdts_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [COEF_BUS_W-1:0] eq_beat_coef;
  output wire [COEF_BUS_W-1:0] eq_coef;

  genvar tap;
  genvar lane;

  // SECTOR START
  // A commit that took a written table makes the next sector start, live or
  // replayed, load that table whatever its coefficient source.
  reg eq_reload_q;
  wire eq_reload = eq_reload_q || regs_eq_reload;
  wire eq_sos = sfe_sb[CRB_SB_VALID] & sfe_sb[CRB_SB_SOS];
  wire [CRB_EQ_LMS_W-1:0] eq_sos_lms = sfe_sb[CRB_SB_REPLAY] ? regs_alt_eq_lms : regs_eq_lms;
  wire eq_from_table = eq_sos && (eq_reload || !eq_sos_lms[CRB_EQ_LMS_SOURCE]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_reload_q <= 1'b0;
    end else begin
      eq_reload_q <= eq_reload && !eq_sos;
    end
  end

  // ERROR BEAT SELECTION
  // Errors count only for the sector that entered last, so the tail of the
  // sector before never moves the coefficients. The first error beat of a
  // short sector can arrive after the next sector has entered, so the starts
  // on their way to the error stage are counted as in the front end.
  reg [PENDING_W-1:0] eq_err_pending_q;  // starts not yet at the error stage
  reg eq_err_own_q;
  wire eq_err_sos = fdts_sb[CRB_SB_VALID] & fdts_sb[CRB_SB_SOS];
  wire eq_err_latest = (eq_err_pending_q == PENDING_ONE);
  wire eq_err_own = !eq_sos && (eq_err_sos ? eq_err_latest : eq_err_own_q);
  wire [CRB_EQ_LMS_W-1:0] eq_err_lms = fdts_sb[CRB_SB_REPLAY] ? regs_alt_eq_lms : regs_eq_lms;
  wire [CRB_FIR_TAPS-1:0] eq_err_mask = fdts_sb[CRB_SB_REPLAY] ? regs_alt_eq_adapt_mask : regs_eq_adapt_mask;
  wire eq_err_use = eq_err_own && fdts_sb[CRB_SB_VALID] && eq_err_lms[CRB_EQ_LMS_EN];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_err_pending_q <= {PENDING_W{1'b0}};
      eq_err_own_q <= 1'b0;
    end else begin
      eq_err_pending_q <= eq_err_pending_q + {{(PENDING_W - 1) {1'b0}}, eq_sos} -
                          {{(PENDING_W - 1) {1'b0}}, eq_err_sos};
      eq_err_own_q <= eq_err_own;
    end
  end

  // ADAPTATION START
  reg [ERR_BEAT_W-1:0] eq_err_next_q;
  wire [ERR_BEAT_W-1:0] eq_err_beat = eq_err_sos ? {ERR_BEAT_W{1'b0}} : eq_err_next_q;
  wire [ERR_BEAT_W+SYMBOL_SHIFT-1:0] eq_err_symbol = {eq_err_beat, {SYMBOL_SHIFT{1'b0}}};
  wire eq_err_started = eq_err_symbol >= {{(ERR_BEAT_W + SYMBOL_SHIFT - CRB_TR_SWITCH_W) {1'b0}},
                                          regs_adapt_start};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_err_next_q <= {ERR_BEAT_W{1'b0}};
    end else if (fdts_sb[CRB_SB_VALID] && !(&eq_err_beat)) begin
      eq_err_next_q <= eq_err_beat + 1'b1;
    end
  end

  // FREEZE OF THE ERROR BEAT
  // The freeze of a beat arrives one clock after it enters the equalizer and
  // is delayed here to meet that beat's error.
  reg [FREEZE_DELAY-1:0] eq_freeze_line_q;
  wire eq_err_frozen = eq_freeze_line_q[FREEZE_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_freeze_line_q <= {FREEZE_DELAY{1'b0}};
    end else begin
      eq_freeze_line_q <= {eq_freeze_line_q[FREEZE_DELAY-2:0], frc_freeze[CRB_FREEZE_LMS]};
    end
  end

  // INPUT HISTORY
  // Beat k of the line entered the FIR k + 1 clocks ago, so the error of a
  // beat meets that beat's window at the end of the line.
  reg [DEPTH*CRB_FE_BUS_W-1:0] eq_hist_q;
  reg [CRB_FE_W-1:0] eq_hist_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_hist_q <= {(DEPTH * CRB_FE_BUS_W) {1'b0}};
      eq_hist_last_q <= {CRB_FE_W{1'b0}};
    end else begin
      eq_hist_q <= {eq_hist_q[(DEPTH-1)*CRB_FE_BUS_W-1:0], sfe_data};
      eq_hist_last_q <= eq_hist_q[DEPTH*CRB_FE_BUS_W-1-:CRB_FE_W];
    end
  end

  // Window position HISTORY + j holds lane j of the beat the error belongs to.
  wire [WINDOW*CRB_FE_W-1:0] eq_window = {
    eq_hist_q[(DEPTH-2)*CRB_FE_BUS_W+:CRB_FE_BUS_W],
    eq_hist_q[(DEPTH-1)*CRB_FE_BUS_W+:CRB_FE_BUS_W],
    eq_hist_last_q
  };

  // ERROR SIGNS
  wire [CRB_LANES-1:0] eq_err_pos;
  wire [CRB_LANES-1:0] eq_err_neg;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_sign
      wire [CRB_ERR_W-1:0] eq_e = fdts_err[lane*CRB_ERR_W+:CRB_ERR_W];

      assign eq_err_neg[lane] = eq_e[CRB_ERR_W-1];
      assign eq_err_pos[lane] = !eq_e[CRB_ERR_W-1] && (eq_e != {CRB_ERR_W{1'b0}});
    end
  endgenerate

  // GRADIENT PER TAP
  reg [CRB_FIR_TAPS*GRAD_W-1:0] eq_grad_s1;
  reg eq_upd_s1;
  reg [CRB_EQ_LMS_STEP_W-1:0] eq_step_s1;
  reg [CRB_FIR_TAPS-1:0] eq_mask_s1;

  generate
    for (tap = 0; tap < CRB_FIR_TAPS; tap = tap + 1) begin : g_grad
      reg [GRAD_W-1:0] eq_grad;
      reg [CRB_FE_W-1:0] eq_x;
      reg [TERM_W-1:0] eq_term;
      integer term_lane;

      always @(*) begin
        eq_grad = {GRAD_W{1'b0}};
        for (term_lane = 0; term_lane < CRB_LANES; term_lane = term_lane + 1) begin
          eq_x = eq_window[(HISTORY+term_lane-tap)*CRB_FE_W+:CRB_FE_W];
          eq_term = eq_err_pos[term_lane] ? {eq_x[CRB_FE_W-1], eq_x} :
                    eq_err_neg[term_lane] ? -{eq_x[CRB_FE_W-1], eq_x} : {TERM_W{1'b0}};
          eq_grad = eq_grad + {{(GRAD_W - TERM_W) {eq_term[TERM_W-1]}}, eq_term};
        end
      end

      always @(posedge clk) begin
        eq_grad_s1[tap*GRAD_W+:GRAD_W] <= eq_grad;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_upd_s1 <= 1'b0;
    end else begin
      eq_upd_s1 <= eq_err_use && eq_err_started && !eq_err_frozen;
    end
  end

  always @(posedge clk) begin
    eq_step_s1 <= eq_err_lms[CRB_EQ_LMS_STEP_W-1:0];
    eq_mask_s1 <= eq_err_mask;
  end

  // COEFFICIENT ACCUMULATORS
  // A sector start loads the table or keeps the adapted values, and drops
  // the update in flight from the sector before. Reset loads the reset
  // table, so a first sector that keeps the adapted values starts from it
  // unless a table was committed since.
  wire eq_apply = eq_upd_s1 && !eq_sos;
  reg [CRB_FIR_TAPS*ACC_W-1:0] eq_acc_q;

  generate
    for (tap = 0; tap < CRB_FIR_TAPS; tap = tap + 1) begin : g_acc
      wire [ACC_W-1:0] eq_acc = eq_acc_q[tap*ACC_W+:ACC_W];
      wire [GRAD_W-1:0] eq_grad = eq_grad_s1[tap*GRAD_W+:GRAD_W];
      wire [STEP_W-1:0] eq_scaled = {eq_grad, {CRB_EQ_LMS_SCALE{1'b0}}};
      wire [STEP_W-1:0] eq_step = $unsigned($signed(eq_scaled) >>> eq_step_s1);
      wire [ACC_W:0] eq_next = {eq_acc[ACC_W-1], eq_acc} -
                               {{(ACC_W + 1 - STEP_W) {eq_step[STEP_W-1]}}, eq_step};
      wire eq_in_range = (eq_next[ACC_W] == eq_next[ACC_W-1]);
      wire [ACC_W-1:0] eq_sat = eq_in_range ? eq_next[ACC_W-1:0] : eq_next[ACC_W] ? ACC_MIN : ACC_MAX;
      wire [CRB_FIR_COEF_W-1:0] eq_table = regs_eq_coef[tap*CRB_FIR_COEF_W+:CRB_FIR_COEF_W];
      localparam [CRB_FIR_COEF_W-1:0] RESET_COEF = (tap == CRB_DEF_EQ_MAIN_TAP) ? CRB_DEF_EQ_MAIN :
          {CRB_FIR_COEF_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          eq_acc_q[tap*ACC_W+:ACC_W] <= {RESET_COEF, {CRB_EQ_LMS_FRAC{1'b0}}};
        end else if (eq_from_table) begin
          eq_acc_q[tap*ACC_W+:ACC_W] <= {eq_table, {CRB_EQ_LMS_FRAC{1'b0}}};
        end else if (eq_apply && eq_mask_s1[tap]) begin
          eq_acc_q[tap*ACC_W+:ACC_W] <= eq_sat;
        end
      end

      assign eq_coef[tap*CRB_FIR_COEF_W+:CRB_FIR_COEF_W] = eq_acc[ACC_W-1:CRB_EQ_LMS_FRAC];
    end
  endgenerate

  assign eq_beat_coef = eq_from_table ? regs_eq_coef : eq_coef;

endmodule
