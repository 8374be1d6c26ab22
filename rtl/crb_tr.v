// Timing recovery: zero-phase start, phase detectors, second-order loop and lock.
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
    frc_estimate_freeze,
    frc_ta_beat,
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
    regs_blw_on,
    regs_alt_blw_on,
    frc_rpl_retimed,
    frc_slew_beat,
    frc_freq_seed,
    frc_freq_seed_valid,
    phase_word,
    tr_lock,
    tr_lol,
    tr_freq,
    tr_phase,
    tr_slew_done,
    tr_seed_take,
    tr_itp_phase
);

  `include "crb_defs.vh"

  localparam SYMBOL_SHIFT = 3;  // symbols per beat, as a shift
  localparam SYMBOL_W = CRB_BEAT_IDX_W + SYMBOL_SHIFT;
  localparam FREQ_SUM_W = CRB_TR_ERR_W + 1;
  localparam MOVE_W = CRB_PHASE_W + 1;
  localparam RECORD_W = CRB_PHASE_W + 1;
  localparam TAG_W = 4 + RECORD_W;
  localparam TAG_ACQ = 0;
  localparam TAG_ZPS = 1;
  localparam TAG_PAIR = 2;  // a pair of the frequency estimate
  localparam TAG_FREE = 3;
  localparam TAG_RECORD = 4;
  localparam ROW_SHIFT = 2;  // the interpolator reads the table at 1/32 UI
  localparam ROW_W = CRB_PHASE_W - ROW_SHIFT;
  localparam ROW_LINE = CRB_TR_ITP_LEAD + 2;  // replay phases back to the first beat of a pair
  localparam ACQ_FREEZE_DELAY = 3;  // preamble DFT and CORDIC
  localparam TRK_FREEZE_DELAY = CRB_EQ_LATENCY + CRB_FDTS_LATENCY + 2;  // and Mueller-Muller sum
  localparam POST_W = 6;
  localparam SLEW_COUNT_W = 3;
  localparam ITP_SLEW = 31;  // under a quarter UI per clock

  // Measurement beats of a live sector, after two settling beats.
  localparam [CRB_BEAT_IDX_W-1:0] ZPS_BEAT = 2;
  localparam [CRB_BEAT_IDX_W-1:0] DRIFT_BEATS = 1 << CRB_TR_DRIFT_SHIFT;

  // A pass without a seed estimates only if the beats up to b + 10 lie
  // below TR_SWITCH, enough for two pairs 8 beats apart.
  localparam DRIFT_END_W = CRB_BEAT_IDX_W + 1;
  localparam [DRIFT_END_W-1:0] DRIFT_END = {1'b0, DRIFT_BEATS >> 1} + 3;

  // A live sector whose loss-of-lock threshold has not armed by this beat
  // offers its frequency as a seed only if the integrator sits at its limit.
  localparam [CRB_BEAT_IDX_W-1:0] SEED_BEAT = 192;

  // The detector restarts on the first front-end beat sampled after the
  // slew: the external interpolator delay and three register stages from
  // the ADC bus to the front-end output.
  localparam [POST_W-1:0] BLANK = CRB_INTERP_DELAY + 3;

  // Tracking waits until equalized beats made only of samples taken after
  // the jump reach the Mueller-Muller sum, one beat more for the FIR span.
  localparam [POST_W-1:0] TRK_BLANK = BLANK + CRB_EQ_LATENCY + CRB_FDTS_LATENCY + 4;
  localparam [POST_W-1:0] POST_MAX = {POST_W{1'b1}};

  // The Mueller-Muller beat sum is scaled so that its slope for the reset
  // {1.0, 0.4, -0.1} target is close to the acquisition detector's, 2^23 per
  // UI. Other targets change the slope, and the tracking gains follow them.
  localparam TRK_SHIFT = 9;
  localparam ACQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W;
  localparam MAG_SHIFT = CRB_PHASE_ACC_W - 12;  // magnitude in 2^-12 UI

  // Integrator ranges in 2^-16 steps per clock.
  localparam [FREQ_SUM_W-1:0] FREQ_LIMIT = CRB_TR_FREQ_LIMIT;
  localparam [FREQ_SUM_W-1:0] FREQ_LIMIT_RETIMED = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam [CRB_FREQ_W-1:0] FREQ_MAX = FREQ_LIMIT[CRB_FREQ_W-1:0];
  localparam [CRB_FREQ_W-1:0] FREQ_MAX_RETIMED = FREQ_LIMIT_RETIMED[CRB_FREQ_W-1:0];
  localparam [CRB_FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;
  localparam [CRB_FREQ_W-1:0] FREQ_MIN_RETIMED = -FREQ_MAX_RETIMED;

  input wire clk;
  input wire rst_n;
  input wire [CRB_SB_W-1:0] frc_sb;
  input wire [CRB_FE_BUS_W-1:0] sfe_data;
  // Only valid, start, end, replay and fault of the sidebands are used. The
  // decisions enter through the ideal samples, which are formed from them.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [CRB_EQ_BUS_W-1:0] fdts_eq;
  input wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input wire [CRB_LANES-1:0] fdts_dec;
  input wire [CRB_SB_W-1:0] fdts_sb;
  input wire [CRB_FREEZE_W-1:0] frc_freeze;
  input wire frc_estimate_freeze;  // timing freeze of the beat on frc_freeze for the estimate
  input wire frc_ta_beat;
  input wire [CRB_TR_CTRL_W-1:0] regs_tr_ctrl;
  input wire [CRB_PHASE_W-1:0] regs_tr_phase;
  input wire [CRB_FREQ_W-1:0] regs_tr_freq;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_acq;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_trk;
  input wire [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  input wire [CRB_PHASE_W-1:0] regs_tr_zps_target;
  input wire [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_lol;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq;
  input wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk;
  input wire regs_blw_on;  // baseline loop enable of live sectors
  input wire regs_alt_blw_on;  // and of replay passes
  /* verilator lint_on UNUSEDSIGNAL */
  input wire frc_rpl_retimed;
  input wire [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  input wire [CRB_FREQ_W-1:0] frc_freq_seed;
  input wire frc_freq_seed_valid;
  output wire [CRB_PHASE_W-1:0] phase_word;
  output wire tr_lock;
  output wire tr_lol;
  output wire [CRB_FREQ_W-1:0] tr_freq;
  output wire [CRB_PHASE_ACC_W-1:0] tr_phase;
  output reg tr_slew_done;
  output reg tr_seed_take;
  output wire [CRB_PHASE_W-1:0] tr_itp_phase;

  wire tr_loop_en = regs_tr_ctrl[CRB_TR_CTRL_LOOP_EN];
  wire tr_zps_en = regs_tr_ctrl[CRB_TR_CTRL_ZPS_EN];

  // REPLAY HOLD
  // The live phase holds from the first beat of a replay pass at the front
  // end until the next live sector starts there.
  wire tr_frc_live_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS] & ~frc_sb[CRB_SB_REPLAY];
  wire tr_frc_replay = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_REPLAY];
  reg  tr_replay_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_replay_hold_q <= 1'b0;
    end else if (tr_frc_replay && frc_sb[CRB_SB_SOS]) begin
      tr_replay_hold_q <= 1'b1;
    end else if (tr_frc_live_sos) begin
      tr_replay_hold_q <= 1'b0;
    end
  end

  wire tr_live_hold = tr_replay_hold_q | tr_frc_replay;

  // Retimed flag aligned with the front-end output.
  reg  tr_retimed_s1;
  reg  tr_retimed_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_retimed_s1 <= 1'b0;
      tr_retimed_s2 <= 1'b0;
    end else begin
      tr_retimed_s1 <= frc_rpl_retimed;
      tr_retimed_s2 <= tr_retimed_s1;
    end
  end

  // SECTOR MODE AND BEAT COUNT
  wire tr_beat = sfe_sb[CRB_SB_VALID];
  wire tr_sos = tr_beat & sfe_sb[CRB_SB_SOS];
  wire tr_eos = tr_beat & sfe_sb[CRB_SB_EOS];
  wire tr_retimed_start = sfe_sb[CRB_SB_REPLAY] & tr_retimed_s2;
  reg tr_replay_q;
  reg tr_retimed_q;
  reg tr_retimed_pass_q;
  reg [CRB_BEAT_IDX_W-1:0] tr_next_beat_q;
  wire [CRB_BEAT_IDX_W-1:0] tr_beat_index = tr_sos ? {CRB_BEAT_IDX_W{1'b0}} : tr_next_beat_q;
  wire tr_count_full = &tr_next_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_replay_q <= 1'b0;
      tr_retimed_q <= 1'b0;
      tr_retimed_pass_q <= 1'b0;
      tr_next_beat_q <= {CRB_BEAT_IDX_W{1'b0}};
    end else if (tr_sos) begin
      tr_replay_q <= sfe_sb[CRB_SB_REPLAY];
      tr_retimed_q <= tr_retimed_start;
      tr_retimed_pass_q <= tr_retimed_start & ~sfe_sb[CRB_SB_EOS];
      tr_next_beat_q <= {{(CRB_BEAT_IDX_W - 1) {1'b0}}, 1'b1};
    end else begin
      if (tr_eos) begin
        tr_retimed_pass_q <= 1'b0;
      end
      if (tr_beat && !tr_count_full) begin
        tr_next_beat_q <= tr_next_beat_q + 1'b1;
      end
    end
  end

  wire tr_live = ~tr_replay_q;
  wire tr_held = tr_replay_q & ~tr_retimed_q;

  // Gains and integrator range of the pass. Bits 7 to 5 of the gain
  // registers are not assigned.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CRB_TR_GAIN_REG_W-1:0] tr_gain_acq = tr_retimed_q ? regs_alt_tr_gain_acq : regs_tr_gain_acq;
  wire [CRB_TR_GAIN_REG_W-1:0] tr_gain_trk = tr_retimed_q ? regs_alt_tr_gain_trk : regs_tr_gain_trk;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FREQ_SUM_W-1:0] tr_freq_limit = tr_retimed_q ? FREQ_LIMIT_RETIMED : FREQ_LIMIT;

  // ZERO-PHASE START
  // Two preamble beats are measured: beats 2 and 3 of a live sector, and in
  // a retimed pass the two beats after the recorded slew beat. A retimed
  // pass without a seed measures every pair of adjacent beats from there
  // until its estimate ends instead.
  wire drift_pending;
  wire tr_drift_wait = drift_pending;
  wire [CRB_BEAT_IDX_W-1:0] tr_zps_first = tr_retimed_q ? frc_slew_beat + 1'b1 : ZPS_BEAT;
  wire [DRIFT_END_W-1:0] tr_drift_end = {1'b0, frc_slew_beat} + DRIFT_END;
  wire [CRB_BEAT_IDX_W-1:0] tr_switch_beats = {
    {(CRB_BEAT_IDX_W - CRB_TR_SWITCH_W + SYMBOL_SHIFT) {1'b0}}, regs_tr_switch[CRB_TR_SWITCH_W-1:SYMBOL_SHIFT]
  };
  wire tr_drift_fits = tr_drift_end <=
      {{(DRIFT_END_W - CRB_TR_SWITCH_W + SYMBOL_SHIFT) {1'b0}}, regs_tr_switch[CRB_TR_SWITCH_W-1:SYMBOL_SHIFT]};
  wire tr_meas_first = tr_beat & ~tr_sos & ~tr_drift_wait & (tr_beat_index == tr_zps_first);
  wire tr_meas_second = tr_beat & ~tr_sos & ~tr_drift_wait & (tr_beat_index == tr_zps_first + 1'b1);
  wire tr_meas_pair = tr_beat & ~tr_sos & tr_drift_wait & (tr_beat_index > tr_zps_first);
  reg tr_meas_second_s1;
  reg tr_meas_pair_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_meas_second_s1 <= 1'b0;
      tr_meas_pair_s1   <= 1'b0;
    end else begin
      tr_meas_second_s1 <= tr_meas_second;
      tr_meas_pair_s1   <= tr_meas_pair;
    end
  end

  wire det_vec_valid;
  wire [CRB_TR_VEC_W-1:0] det_vec_i;
  wire [CRB_TR_VEC_W-1:0] det_vec_q;
  wire det_mm_valid;
  wire [CRB_TR_MM_W-1:0] det_mm;
  wire [CRB_TR_SUM_W-1:0] det_swing;
  wire [CRB_TR_SUM_W-1:0] det_level;
  wire det_flagged;
  reg [CRB_TR_VEC_W-1:0] tr_zps_i_q;
  reg [CRB_TR_VEC_W-1:0] tr_zps_q_q;

  always @(posedge clk) begin
    if (det_vec_valid) begin
      tr_zps_i_q <= det_vec_i;
      tr_zps_q_q <= det_vec_q;
    end
  end

  // The second beat is added on the way into the CORDIC, which saves a
  // clock ahead of the move.
  wire tr_zps_go = tr_meas_second_s1 | tr_meas_pair_s1;
  wire [CRB_TR_VEC_W-1:0] tr_zps_i = tr_zps_i_q + det_vec_i;
  wire [CRB_TR_VEC_W-1:0] tr_zps_q = tr_zps_q_q + det_vec_q;

  // DETECTORS
  crb_tr_det u_det (
      .clk(clk),
      .rst_n(rst_n),
      .sfe_data(sfe_data),
      .sfe_valid(tr_beat),
      .fdts_eq(fdts_eq),
      .fdts_ideal(fdts_ideal),
      .fdts_valid(fdts_sb[CRB_SB_VALID]),
      .fdts_fault(fdts_sb[CRB_SB_FAULT]),
      .det_vec_valid(det_vec_valid),
      .det_vec_i(det_vec_i),
      .det_vec_q(det_vec_q),
      .det_mm_valid(det_mm_valid),
      .det_mm(det_mm),
      .det_swing(det_swing),
      .det_level(det_level),
      .det_flagged(det_flagged)
  );

  // BLANKING AND SCHEDULE
  // The slew counter runs in every mode, so blanking and the acquisition
  // start follow the same schedule whether or not the phase moved. A
  // retimed pass with ZPS_EN clear and no estimate never moves, so it
  // acquires from the first beat after the slew beat.
  wire tr_no_move = tr_retimed_q & ~tr_zps_en & ~drift_pending;
  wire tr_open_early = tr_meas_first & tr_no_move;
  reg [SLEW_COUNT_W-1:0] tr_slew_count_q;
  reg tr_slew_end_q;
  reg tr_post_run_q;
  reg [POST_W-1:0] tr_post_q;
  reg tr_tracking_q;
  wire tr_acq_open = tr_post_run_q & (tr_post_q >= BLANK);
  wire tr_vec_open = tr_post_run_q & (tr_post_q >= BLANK + 1);
  wire tr_trk_open = tr_post_run_q & (tr_post_q >= TRK_BLANK) & tr_tracking_q;
  wire [SYMBOL_W-1:0] tr_symbols = {tr_beat_index, {SYMBOL_SHIFT{1'b0}}};
  wire tr_switch_due = tr_symbols >= {{(SYMBOL_W - CRB_TR_SWITCH_W) {1'b0}}, regs_tr_switch};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_post_run_q <= 1'b0;
      tr_post_q <= {POST_W{1'b0}};
      tr_tracking_q <= 1'b0;
    end else if (tr_sos) begin
      tr_post_run_q <= 1'b0;
      tr_post_q <= {POST_W{1'b0}};
      tr_tracking_q <= 1'b0;
    end else begin
      if (tr_slew_end_q) begin
        tr_post_run_q <= 1'b1;
        tr_post_q <= {{(POST_W - 1) {1'b0}}, 1'b1};
      end else if (tr_open_early) begin
        tr_post_run_q <= 1'b1;
        tr_post_q <= BLANK + 1'b1;
      end else if (tr_post_run_q && tr_post_q != POST_MAX) begin
        tr_post_q <= tr_post_q + 1'b1;
      end
      if (tr_beat && tr_switch_due) begin
        tr_tracking_q <= 1'b1;
      end
    end
  end

  // PREAMBLE ANGLE
  wire tr_acq_beat = det_vec_valid & tr_vec_open & ~tr_tracking_q;
  wire [CRB_TR_VEC_W-1:0] tr_cordic_i = tr_zps_go ? tr_zps_i : det_vec_i;
  wire [CRB_TR_VEC_W-1:0] tr_cordic_q = tr_zps_go ? tr_zps_q : det_vec_q;
  wire [TAG_W-1:0] tr_cordic_tag;
  wire tr_pair_free;
  wire [RECORD_W-1:0] tr_pair_record;
  assign tr_cordic_tag[TAG_ACQ] = tr_acq_beat & ~tr_zps_go;
  assign tr_cordic_tag[TAG_ZPS] = tr_meas_second_s1;
  assign tr_cordic_tag[TAG_PAIR] = tr_meas_pair_s1;
  assign tr_cordic_tag[TAG_FREE] = tr_pair_free;
  assign tr_cordic_tag[TAG_RECORD+:RECORD_W] = tr_pair_record;
  wire angle_valid;
  wire [TAG_W-1:0] angle_tag;
  wire [CRB_TR_ANGLE_W-1:0] angle;

  crb_tr_cordic #(
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .vec_valid(tr_zps_go | tr_acq_beat),
      .vec_tag(tr_cordic_tag),
      .vec_i(tr_cordic_i),
      .vec_q(tr_cordic_q),
      .angle_valid(angle_valid),
      .angle_tag(angle_tag),
      .angle(angle)
  );

  // ZERO-PHASE MOVE
  // The measured phase is rounded to the nearest step, and the move to the
  // target is read as a signed 7-bit number. In a pass without a seed only
  // the estimate's first free pair makes this move, with ZPS_EN clear too.
  // The estimate's second move is made with ZPS_EN clear too, because
  // acquisition alone cannot pull in the phase of a large offset before
  // TR_SWITCH. It sets the replay phase outright, so it takes out the phase
  // already in the accumulator.
  wire drift_accept;
  wire drift_quit;
  wire drift_apply;
  wire [CRB_TR_ANGLE_W-1:0] drift_aim;
  reg [CRB_PHASE_ACC_W-1:0] tr_itp_acc_q;
  wire tr_zps_result = angle_valid & angle_tag[TAG_ZPS];
  wire tr_first_result = tr_zps_result | drift_accept;
  wire tr_move_result = (tr_first_result & ~tr_no_move) | drift_apply;
  wire [CRB_TR_ANGLE_W-1:0] tr_zps_angle = drift_apply ? drift_aim : angle;
  wire [CRB_PHASE_W-1:0] tr_zps_phase = tr_zps_angle[CRB_TR_ANGLE_W-1-:CRB_PHASE_W] +
      {{(CRB_PHASE_W - 1) {1'b0}}, tr_zps_angle[CRB_TR_ANGLE_W-CRB_PHASE_W-1]};
  wire [CRB_PHASE_W-1:0] tr_zps_from = drift_apply ? tr_itp_acc_q[CRB_PHASE_ACC_W-1-:CRB_PHASE_W] :
      {CRB_PHASE_W{1'b0}};
  wire [CRB_PHASE_W-1:0] tr_zps_diff = regs_tr_zps_target - tr_zps_phase - tr_zps_from;
  wire tr_zps_apply_now = tr_move_result & (tr_zps_en | drift_accept | drift_apply) & ~tr_held;

  wire [MOVE_W-1:0] tr_move_size = tr_zps_diff[CRB_PHASE_W-1] ?
      -{tr_zps_diff[CRB_PHASE_W-1], tr_zps_diff} : {1'b0, tr_zps_diff};
  wire [MOVE_W-1:0] tr_move_size_used = tr_zps_apply_now ? tr_move_size : {MOVE_W{1'b0}};
  wire [SLEW_COUNT_W-1:0] tr_slew_clocks_live =
      (tr_move_size_used <= CRB_PHASE_SLEW) ? 1 : (tr_move_size_used <= 2 * CRB_PHASE_SLEW) ? 2 :
      (tr_move_size_used <= 3 * CRB_PHASE_SLEW) ? 3 : 4;
  wire [SLEW_COUNT_W-1:0] tr_slew_clocks_itp =
      (tr_move_size_used <= ITP_SLEW) ? 1 : (tr_move_size_used <= 2 * ITP_SLEW) ? 2 : 3;

  // The move enters the accumulator in the clock of the angle, and the slew
  // count starts with the move in the accumulator, so it reaches 1 in the
  // clock before the last step leaves the word register. A pass that waits
  // for its second move starts its schedule from it, or from the clock after
  // a freeze ends the estimate.
  wire tr_drift_restart = drift_quit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_slew_count_q <= {SLEW_COUNT_W{1'b0}};
      tr_slew_end_q <= 1'b0;
      tr_slew_done <= 1'b0;
    end else begin
      if (tr_sos) begin
        tr_slew_count_q <= {SLEW_COUNT_W{1'b0}};
      end else if (tr_move_result) begin
        tr_slew_count_q <= tr_retimed_q ? tr_slew_clocks_itp : tr_slew_clocks_live;
      end else if (tr_slew_count_q != {SLEW_COUNT_W{1'b0}}) begin
        tr_slew_count_q <= tr_slew_count_q - 1'b1;
      end
      tr_slew_end_q <= ~tr_sos & (((tr_slew_count_q == 1) & ~tr_drift_wait) | tr_drift_restart);
      tr_slew_done  <= ~tr_sos & (tr_slew_count_q == 1) & tr_live;
    end
  end

  wire tr_zps_move_now = tr_zps_apply_now & ~tr_sos;
  wire [CRB_PHASE_ACC_W-1:0] tr_move_acc = {tr_zps_diff, {CRB_PHASE_FRAC{1'b0}}};
  wire [CRB_PHASE_ACC_W-1:0] tr_live_move =
      (tr_zps_move_now && !tr_retimed_q) ? tr_move_acc : {CRB_PHASE_ACC_W{1'b0}};
  wire [CRB_PHASE_ACC_W-1:0] tr_itp_move =
      (tr_zps_move_now && tr_retimed_q) ? tr_move_acc : {CRB_PHASE_ACC_W{1'b0}};

  // LOOP ERROR
  // Acquisition uses the preamble angle against the target, tracking the
  // Mueller-Muller sum. Both are in 2^-16 steps, positive when the sampling
  // instant must move later.
  wire [CRB_TR_ANGLE_W-1:0] tr_acq_angle_err = {regs_tr_zps_target, 3'b000} - angle;
  wire [CRB_TR_ERR_W-1:0] tr_acq_err = {
    {(CRB_TR_ERR_W - CRB_TR_ANGLE_W - ACQ_SHIFT) {tr_acq_angle_err[CRB_TR_ANGLE_W-1]}},
    tr_acq_angle_err,
    {ACQ_SHIFT{1'b0}}
  };
  wire [CRB_TR_ERR_W-1:0] tr_trk_err = {
    {(CRB_TR_ERR_W - CRB_TR_MM_W - TRK_SHIFT) {det_mm[CRB_TR_MM_W-1]}}, det_mm, {TRK_SHIFT{1'b0}}
  };
  // An error formed in the sector-start clock is dropped, because the
  // windows of the sector before close only at the end of that clock.
  wire tr_acq_use = angle_valid & angle_tag[TAG_ACQ] & tr_acq_open & ~tr_sos;
  wire tr_trk_use = det_mm_valid & tr_trk_open & ~tr_sos;

  // COASTING AND ASPERITY
  // The timing freeze and the asperity flag of a beat arrive one clock after
  // the beat leaves the front end and are delayed in one line to the clock
  // in which that beat's error is formed. The asperity flag disarms the
  // threshold rule at that error and keeps it from the swing rule, and the
  // acquisition limit is counted again from the last such beat.
  localparam FLAG_FREEZE = 0;
  localparam FLAG_TA = 1;
  localparam FLAG_W = 2;

  reg [TRK_FREEZE_DELAY*FLAG_W-1:0] tr_flag_line_q;
  wire tr_acq_frozen = tr_flag_line_q[(ACQ_FREEZE_DELAY-1)*FLAG_W+FLAG_FREEZE];
  wire tr_trk_frozen = tr_flag_line_q[(TRK_FREEZE_DELAY-1)*FLAG_W+FLAG_FREEZE];
  wire tr_frozen = (tr_trk_use || (!tr_acq_use && tr_tracking_q)) ? tr_trk_frozen : tr_acq_frozen;
  wire tr_ta_disarm = tr_flag_line_q[(TRK_FREEZE_DELAY-1)*FLAG_W+FLAG_TA];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_flag_line_q <= {(TRK_FREEZE_DELAY * FLAG_W) {1'b0}};
    end else begin
      tr_flag_line_q <= {
        tr_flag_line_q[(TRK_FREEZE_DELAY-1)*FLAG_W-1:0], frc_ta_beat, frc_freeze[CRB_FREEZE_TIMING]
      };
    end
  end

  reg tr_ta_seen_q;
  reg [CRB_FLT_LOL_LIMIT_W-1:0] tr_ta_beats_q;  // beats since the last asperity beat
  wire [CRB_FLT_LOL_LIMIT_W-1:0] tr_ta_beats = frc_ta_beat ? {{(CRB_FLT_LOL_LIMIT_W - 1) {1'b0}}, 1'b1} :
      tr_ta_beats_q + 1'b1;
  wire tr_ta_due = (tr_ta_seen_q | frc_ta_beat) & tr_beat & ~tr_sos &
      (tr_ta_beats == regs_flt_lol[CRB_FLT_LOL_LIMIT_LSB+:CRB_FLT_LOL_LIMIT_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_ta_seen_q  <= 1'b0;
      tr_ta_beats_q <= {CRB_FLT_LOL_LIMIT_W{1'b0}};
    end else if (tr_sos) begin
      tr_ta_seen_q  <= 1'b0;
      tr_ta_beats_q <= {CRB_FLT_LOL_LIMIT_W{1'b0}};
    end else if (frc_ta_beat || (tr_beat && tr_ta_seen_q)) begin
      tr_ta_seen_q  <= 1'b1;
      tr_ta_beats_q <= tr_ta_beats;
    end
  end

  wire tr_err_sample = tr_loop_en & ~tr_frozen & (tr_acq_use | tr_trk_use);
  wire tr_err_loop = tr_err_sample & ~tr_held;
  wire [CRB_TR_ERR_W-1:0] tr_err = tr_trk_use ? tr_trk_err : tr_acq_err;
  wire [CRB_TR_GAIN_W-1:0] tr_prop_shift = tr_trk_use ? tr_gain_trk[0+:CRB_TR_GAIN_W] :
      tr_gain_acq[0+:CRB_TR_GAIN_W];
  wire [CRB_TR_GAIN_W-1:0] tr_int_shift = tr_trk_use ?
      tr_gain_trk[CRB_TR_GAIN_INT_LSB+:CRB_TR_GAIN_W] : tr_gain_acq[CRB_TR_GAIN_INT_LSB+:CRB_TR_GAIN_W];

  // PROPORTIONAL AND INTEGRAL PATHS
  // The phase is modulo one UI, so the proportional term keeps only the
  // accumulator's width.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CRB_TR_ERR_W-1:0] tr_prop_full = $unsigned($signed(tr_err) >>> tr_prop_shift);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CRB_PHASE_ACC_W-1:0] tr_prop_s1;
  reg [CRB_TR_ERR_W-1:0] tr_int_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_prop_s1 <= {CRB_PHASE_ACC_W{1'b0}};
      tr_int_s1  <= {CRB_TR_ERR_W{1'b0}};
    end else if (tr_err_loop) begin
      tr_prop_s1 <= tr_prop_full[CRB_PHASE_ACC_W-1:0];
      tr_int_s1  <= $unsigned($signed(tr_err) >>> tr_int_shift);
    end else begin
      tr_prop_s1 <= {CRB_PHASE_ACC_W{1'b0}};
      tr_int_s1  <= {CRB_TR_ERR_W{1'b0}};
    end
  end

  // DRIFT ESTIMATE
  // The freeze of a beat arrives with its registered measure flag, so a
  // pair is free when neither that freeze nor the one of the clock before
  // is set. A beat that only a recorded span freezes can count as free,
  // because the fault detectors judge the replayed codes again.
  // The phase applied to a beat left the replay slew six clocks before the
  // beat was at the front-end output.
  wire [CRB_FREQ_W-1:0] drift_freq;
  reg tr_pair_frozen_q;
  reg [ROW_LINE*ROW_W-1:0] tr_row_line_q;
  wire [ROW_W-1:0] tr_row_first = tr_row_line_q[(ROW_LINE-1)*ROW_W+:ROW_W];
  wire [ROW_W-1:0] tr_row_second = tr_row_line_q[(ROW_LINE-2)*ROW_W+:ROW_W];
  assign tr_pair_free = ~tr_pair_frozen_q & ~frc_estimate_freeze;
  assign tr_pair_record = {tr_row_first[ROW_W-1], tr_row_first, {ROW_SHIFT{1'b0}}} +
      {tr_row_second[ROW_W-1], tr_row_second, {ROW_SHIFT{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_pair_frozen_q <= 1'b0;
      tr_row_line_q <= {(ROW_LINE * ROW_W) {1'b0}};
    end else begin
      tr_pair_frozen_q <= frc_estimate_freeze;
      tr_row_line_q <= {
        tr_row_line_q[(ROW_LINE-1)*ROW_W-1:0], tr_itp_phase[CRB_PHASE_W-1:ROW_SHIFT]
      };
    end
  end

  crb_tr_drift #(
      .PAIR_BEATS(DRIFT_BEATS)
  ) u_drift (
      .clk(clk),
      .rst_n(rst_n),
      .drift_start(tr_sos),
      .drift_stop(tr_eos),
      .drift_enable(tr_retimed_start & ~frc_freq_seed_valid & tr_drift_fits),
      .drift_first_beat(frc_slew_beat + 1'b1),
      .drift_switch_beats(tr_switch_beats),
      .drift_result(angle_valid & angle_tag[TAG_PAIR]),
      .drift_angle(angle),
      .drift_free(angle_tag[TAG_FREE]),
      .drift_record(angle_tag[TAG_RECORD+:RECORD_W]),
      .drift_pending(drift_pending),
      .drift_accept(drift_accept),
      .drift_quit(drift_quit),
      .drift_apply(drift_apply),
      .drift_freq(drift_freq),
      .drift_aim(drift_aim)
  );

  // FREQUENCY INTEGRATOR
  // The integrator restarts at every sector: from TR_FREQ on a live sector,
  // and on a retimed pass from the seed or else from zero until the drift
  // estimate. It follows TR_FREQ while the loop is disabled.
  reg [CRB_FREQ_W-1:0] tr_freq_q;
  wire [FREQ_SUM_W-1:0] tr_freq_sum = {
    {(FREQ_SUM_W - CRB_FREQ_W) {tr_freq_q[CRB_FREQ_W-1]}}, tr_freq_q
  } + {tr_int_s1[CRB_TR_ERR_W-1], tr_int_s1};
  wire tr_freq_high = $signed(tr_freq_sum) > $signed(tr_freq_limit);
  wire tr_freq_low = $signed(tr_freq_sum) < $signed(-tr_freq_limit);
  wire [CRB_FREQ_W-1:0] tr_freq_max = tr_retimed_q ? FREQ_MAX_RETIMED : FREQ_MAX;
  wire [CRB_FREQ_W-1:0] tr_freq_min = tr_retimed_q ? FREQ_MIN_RETIMED : FREQ_MIN;
  wire [CRB_FREQ_W-1:0] tr_freq_clamped = tr_freq_high ? tr_freq_max :
      tr_freq_low ? tr_freq_min : tr_freq_sum[CRB_FREQ_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_freq_q <= {CRB_FREQ_W{1'b0}};
    end else if (!tr_loop_en) begin
      tr_freq_q <= regs_tr_freq;
    end else if (tr_sos) begin
      tr_freq_q <= !tr_retimed_start ? regs_tr_freq :
          frc_freq_seed_valid ? frc_freq_seed : {CRB_FREQ_W{1'b0}};
    end else if (drift_apply) begin
      tr_freq_q <= drift_freq;
    end else begin
      tr_freq_q <= tr_freq_clamped;
    end
  end

  assign tr_freq = tr_freq_q;

  // FREQUENCY SEED
  // A live sector offers F once, in the clock after the loss-of-lock
  // threshold is first armed, or after SEED_BEAT with F at the live limit.
  // The capture keeps tr_freq of that clock for a retimed pass, whose stream
  // runs at the disk's own frequency.
  wire tr_lock_armed;
  reg tr_seed_done_q;
  wire tr_freq_pinned = (tr_freq_q == FREQ_MAX) | (tr_freq_q == FREQ_MIN);
  wire tr_seed_late = tr_beat & (tr_beat_index == SEED_BEAT) & tr_freq_pinned;
  wire tr_seed_now = tr_live & tr_loop_en & ~tr_sos & ~tr_seed_done_q &
      (tr_lock_armed | tr_seed_late);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_seed_done_q <= 1'b0;
      tr_seed_take   <= 1'b0;
    end else begin
      tr_seed_done_q <= ~tr_sos & (tr_seed_done_q | tr_seed_now);
      tr_seed_take   <= tr_seed_now;
    end
  end

  // LIVE PHASE ACCUMULATOR
  // A disabled loop adds TR_FREQ itself, so a new value acts in its first
  // clock, and loads TR_PHASE at a live sector start only with zero-phase
  // start off. The measured beats are sampled with the word the previous
  // sector left, so the move must be added to that word, not to TR_PHASE.
  reg [CRB_PHASE_ACC_W-1:0] tr_acc_q;
  wire [CRB_FREQ_W-1:0] tr_acc_freq = tr_loop_en ? tr_freq_q : regs_tr_freq;
  wire [CRB_PHASE_ACC_W-1:0] tr_acc_step = {
    {(CRB_PHASE_ACC_W - CRB_FREQ_W) {tr_acc_freq[CRB_FREQ_W-1]}}, tr_acc_freq
  };
  wire [CRB_PHASE_ACC_W-1:0] tr_prop_acc = tr_prop_s1;
  wire [CRB_PHASE_ACC_W-1:0] tr_live_prop = tr_live ? tr_prop_acc : {CRB_PHASE_ACC_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_acc_q <= {CRB_PHASE_ACC_W{1'b0}};
    end else if (tr_frc_live_sos && !tr_loop_en && !tr_zps_en) begin
      tr_acc_q <= {regs_tr_phase, {CRB_PHASE_FRAC{1'b0}}};
    end else if (!tr_live_hold) begin
      tr_acc_q <= tr_acc_q + tr_acc_step + tr_live_prop + tr_live_move;
    end
  end

  assign tr_phase = tr_acc_q;

  crb_tr_slew #(
      .LIMIT(CRB_PHASE_SLEW)
  ) u_word_slew (
      .clk(clk),
      .rst_n(rst_n),
      .hold(tr_live_hold),
      .target(tr_acc_q[CRB_PHASE_ACC_W-1-:CRB_PHASE_W]),
      .word(phase_word)
  );

  // REPLAY PHASE ACCUMULATOR
  // It runs only between the first and last beat of a retimed pass at the
  // front-end output and is zero otherwise.
  wire [CRB_PHASE_ACC_W-1:0] tr_itp_step = {
    {(CRB_PHASE_ACC_W - CRB_FREQ_W) {tr_freq_q[CRB_FREQ_W-1]}}, tr_freq_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_itp_acc_q <= {CRB_PHASE_ACC_W{1'b0}};
    end else if (!tr_retimed_pass_q || !tr_loop_en) begin
      tr_itp_acc_q <= {CRB_PHASE_ACC_W{1'b0}};
    end else begin
      tr_itp_acc_q <= tr_itp_acc_q + tr_itp_step + tr_prop_acc + tr_itp_move;
    end
  end

  crb_tr_slew #(
      .LIMIT(ITP_SLEW)
  ) u_itp_slew (
      .clk(clk),
      .rst_n(rst_n),
      .hold(1'b0),
      .target(tr_itp_acc_q[CRB_PHASE_ACC_W-1-:CRB_PHASE_W]),
      .word(tr_itp_phase)
  );

  // LOCK
  wire [CRB_TR_ERR_W-1:0] tr_err_abs = tr_err[CRB_TR_ERR_W-1] ? -tr_err : tr_err;
  wire [CRB_TR_ERR_W-1:0] tr_err_mag = tr_err_abs >> MAG_SHIFT;
  wire tr_mag_over = |tr_err_mag[CRB_TR_ERR_W-1:CRB_TR_MAG_W];
  wire [CRB_TR_MAG_W-1:0] tr_lock_mag = tr_mag_over ? {CRB_TR_MAG_W{1'b1}} :
      tr_err_mag[CRB_TR_MAG_W-1:0];
  // An asperity before the limit beat leaves the limit to its repeat after
  // the asperity, because the tail can hold M above the lock threshold with
  // the phase right.
  wire tr_lol_due = tr_loop_en & tr_beat & ~tr_sos & ~tr_ta_seen_q & ~frc_ta_beat &
      ({{(CRB_FLT_LOL_LIMIT_W - CRB_BEAT_IDX_W) {1'b0}}, tr_beat_index} ==
       regs_flt_lol[CRB_FLT_LOL_LIMIT_LSB+:CRB_FLT_LOL_LIMIT_W]);

  crb_tr_lock u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .lock_start(tr_sos | ~tr_loop_en),
      .lock_sample(tr_err_sample),
      .lock_coast(tr_loop_en & tr_frozen),
      .lock_disarm(tr_ta_disarm),
      .lock_tracking(tr_trk_use),
      .lock_limit(tr_lol_due | tr_ta_due),
      .lock_blw_on(tr_replay_q ? regs_alt_blw_on : regs_blw_on),
      .lock_mag(tr_lock_mag),
      .lock_swing(det_swing),
      .lock_level(det_level),
      .lock_flagged(det_flagged),
      .regs_tr_lock(regs_tr_lock),
      .lock_lol_threshold(regs_flt_lol[CRB_TR_MAG_W-1:0]),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .lock_armed(tr_lock_armed)
  );

endmodule
