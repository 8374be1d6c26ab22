// Timing recovery loop filter, phase accumulator and slew-limited phase word.
module crb_tr (
    clk,
    rst_n,
    frc_sb,
    sfe_data,
    sfe_sb,
    fdts_eq,
    fdts_ideal,
    fdts_dec,
    fdts_sb,
    frc_freeze,
    regs_tr_ctrl,
    regs_tr_phase,
    regs_tr_freq,
    regs_tr_gain_acq,
    regs_tr_gain_trk,
    regs_tr_switch,
    regs_tr_zps_target,
    regs_tr_lock,
    regs_flt_lol,
    regs_alt_tr_gain_acq,
    regs_alt_tr_gain_trk,
    frc_rpl_retimed,
    frc_slew_beat,
    phase_word,
    tr_lock,
    tr_lol,
    tr_freq,
    tr_phase,
    tr_slew_done,
    tr_itp_phase
);

  `include "crb_defs.vh"

  localparam CTRL_W = 2;
  localparam CTRL_LOOP_EN = 0;
  localparam FREEZE_W = 4;
  localparam FREEZE_TIMING = 0;
  localparam GAIN_REG_W = 13;
  localparam GAIN_PROP_LSB = 0;
  localparam GAIN_INT_LSB = 8;
  localparam SWITCH_W = 11;
  localparam SYMBOL_W = SWITCH_W + 1;
  localparam BEAT_SYMBOLS = CRB_LANES;
  localparam DET_W = CRB_PHASE_ACC_W;  // detector error, 2^-16 steps
  localparam FREQ_SUM_W = DET_W + 1;
  localparam STEP_W = CRB_PHASE_W;
  localparam HALF_TURN = 1 << (CRB_PHASE_W - 1);

  // Integrator range is +-500 ppm of the sample clock, 0.512 steps per clock.
  localparam [FREQ_SUM_W-1:0] FREQ_LIMIT = 33554;
  localparam [CRB_FREQ_W-1:0] FREQ_MAX = FREQ_LIMIT[CRB_FREQ_W-1:0];
  localparam [CRB_FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;

  localparam [STEP_W-1:0] SLEW_MAX = CRB_PHASE_SLEW;
  localparam [STEP_W-1:0] HALF_TURN_STEPS = HALF_TURN;
  localparam [SYMBOL_W-1:0] SYMBOL_STEP = BEAT_SYMBOLS;

  input wire clk;
  input wire rst_n;
  input wire [CRB_SB_W-1:0] frc_sb;
  // The phase detectors, zero-phase start and lock detector are not built,
  // so the sample, decision and zero-phase inputs are unused, and so are the
  // unassigned bits of the control and gain registers.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_FE_BUS_W-1:0] sfe_data;
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [CRB_EQ_BUS_W-1:0] fdts_eq;
  input wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input wire [CRB_LANES-1:0] fdts_dec;
  input wire [CRB_SB_W-1:0] fdts_sb;
  input wire [FREEZE_W-1:0] frc_freeze;
  input wire [CTRL_W-1:0] regs_tr_ctrl;
  input wire [CRB_PHASE_W-1:0] regs_tr_phase;
  input wire [CRB_FREQ_W-1:0] regs_tr_freq;
  input wire [GAIN_REG_W-1:0] regs_tr_gain_acq;
  input wire [GAIN_REG_W-1:0] regs_tr_gain_trk;
  input wire [SWITCH_W-1:0] regs_tr_switch;
  input wire [CRB_PHASE_W-1:0] regs_tr_zps_target;
  input wire [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_lol;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk;
  input wire frc_rpl_retimed;
  input wire [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [CRB_PHASE_W-1:0] phase_word;
  output wire tr_lock;
  output wire tr_lol;
  output wire [CRB_FREQ_W-1:0] tr_freq;
  output wire [CRB_PHASE_ACC_W-1:0] tr_phase;
  output wire tr_slew_done;
  output wire [CRB_PHASE_W-1:0] tr_itp_phase;

  wire tr_live_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS] & ~frc_sb[CRB_SB_REPLAY];
  wire tr_replay = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_REPLAY];
  wire tr_loop_en = regs_tr_ctrl[CTRL_LOOP_EN];

  // GAIN SCHEDULE
  // Acquisition gains hold for TR_SWITCH symbols of a live sector.
  reg [SYMBOL_W-1:0] tr_symbols_q;
  wire tr_tracking = (tr_symbols_q >= {1'b0, regs_tr_switch});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_symbols_q <= {SYMBOL_W{1'b0}};
    end else if (tr_live_sos) begin
      tr_symbols_q <= SYMBOL_STEP;
    end else if (frc_sb[CRB_SB_VALID] && !frc_sb[CRB_SB_REPLAY] && !tr_tracking) begin
      tr_symbols_q <= tr_symbols_q + SYMBOL_STEP;
    end
  end

  wire [CRB_TR_GAIN_W-1:0] tr_prop_shift = tr_tracking ?
      regs_tr_gain_trk[GAIN_PROP_LSB+:CRB_TR_GAIN_W] : regs_tr_gain_acq[GAIN_PROP_LSB+:CRB_TR_GAIN_W];
  wire [CRB_TR_GAIN_W-1:0] tr_int_shift = tr_tracking ?
      regs_tr_gain_trk[GAIN_INT_LSB+:CRB_TR_GAIN_W] : regs_tr_gain_acq[GAIN_INT_LSB+:CRB_TR_GAIN_W];

  // DETECTOR INPUT
  // No phase detector drives the filter, so its error is zero. A frozen or
  // disabled loop also sees zero error and coasts at its frequency.
  wire [DET_W-1:0] tr_det_err = {DET_W{1'b0}};
  wire tr_det_en = tr_loop_en & ~frc_freeze[FREEZE_TIMING];
  wire [DET_W-1:0] tr_err = tr_det_en ? tr_det_err : {DET_W{1'b0}};

  // PROPORTIONAL AND INTEGRAL PATHS
  reg [DET_W-1:0] tr_prop_s1;
  reg [DET_W-1:0] tr_int_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_prop_s1 <= {DET_W{1'b0}};
      tr_int_s1  <= {DET_W{1'b0}};
    end else begin
      tr_prop_s1 <= $unsigned($signed(tr_err) >>> tr_prop_shift);
      tr_int_s1  <= $unsigned($signed(tr_err) >>> tr_int_shift);
    end
  end

  // FREQUENCY INTEGRATOR
  // The loop restarts from TR_FREQ on every live sector start and follows it
  // while disabled. Only the integrated value saturates.
  reg [CRB_FREQ_W-1:0] tr_freq_q;
  wire [FREQ_SUM_W-1:0] tr_freq_sum = {
    {(FREQ_SUM_W - CRB_FREQ_W) {tr_freq_q[CRB_FREQ_W-1]}}, tr_freq_q
  } + {{(FREQ_SUM_W - DET_W) {tr_int_s1[DET_W-1]}}, tr_int_s1};
  wire tr_freq_high = $signed(tr_freq_sum) > $signed(FREQ_LIMIT);
  wire tr_freq_low = $signed(tr_freq_sum) < $signed(-FREQ_LIMIT);
  wire [CRB_FREQ_W-1:0] tr_freq_clamped = tr_freq_high ? FREQ_MAX :
                                          tr_freq_low ? FREQ_MIN : tr_freq_sum[CRB_FREQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_freq_q <= {CRB_FREQ_W{1'b0}};
    end else if (!tr_loop_en || tr_live_sos) begin
      tr_freq_q <= regs_tr_freq;
    end else begin
      tr_freq_q <= tr_freq_clamped;
    end
  end

  assign tr_freq = tr_freq_q;

  // PHASE ACCUMULATOR
  // A disabled loop adds TR_FREQ itself, so a new value acts in its first
  // clock.
  reg [CRB_PHASE_ACC_W-1:0] tr_acc_q;
  wire [CRB_FREQ_W-1:0] tr_acc_freq = tr_loop_en ? tr_freq_q : regs_tr_freq;
  wire [CRB_PHASE_ACC_W-1:0] tr_acc_step = {
    {(CRB_PHASE_ACC_W - CRB_FREQ_W) {tr_acc_freq[CRB_FREQ_W-1]}}, tr_acc_freq
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_acc_q <= {CRB_PHASE_ACC_W{1'b0}};
    end else if (tr_live_sos) begin
      tr_acc_q <= {regs_tr_phase, {CRB_PHASE_FRAC{1'b0}}};
    end else begin
      tr_acc_q <= tr_acc_q + tr_acc_step + tr_prop_s1;
    end
  end

  assign tr_phase = tr_acc_q;

  // PHASE WORD SLEW
  // The word takes the shorter way to the accumulator, up on a half turn.
  wire [STEP_W-1:0] tr_ahead = tr_acc_q[CRB_PHASE_ACC_W-1:CRB_PHASE_FRAC] - phase_word;
  wire [STEP_W-1:0] tr_behind = phase_word - tr_acc_q[CRB_PHASE_ACC_W-1:CRB_PHASE_FRAC];
  wire tr_move_up = (tr_ahead <= HALF_TURN_STEPS);
  wire [STEP_W-1:0] tr_up_step = (tr_ahead > SLEW_MAX) ? SLEW_MAX : tr_ahead;
  wire [STEP_W-1:0] tr_down_step = (tr_behind > SLEW_MAX) ? SLEW_MAX : tr_behind;
  wire [STEP_W-1:0] tr_word_next = tr_move_up ? phase_word + tr_up_step : phase_word - tr_down_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_word <= {CRB_PHASE_W{1'b0}};
    end else if (!tr_replay) begin
      phase_word <= tr_word_next;
    end
  end

  // LOCK
  // Lock and loss-of-lock detection is not built, so neither is reported.
  assign tr_lock = 1'b0;
  assign tr_lol = 1'b0;

  // REPLAY RETIMING
  // Zero-phase start and the retimed mode are not built, so no slew is
  // reported and the replay interpolator stays at phase 0.
  assign tr_slew_done = 1'b0;
  assign tr_itp_phase = {CRB_PHASE_W{1'b0}};

endmodule
