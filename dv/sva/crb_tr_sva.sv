// Bound checker of the timing unit's phase outputs, integrator range and lock flags.
module crb_tr_sva (
    clk,
    rst_n,
    phase_word,
    tr_itp_phase,
    tr_freq,
    tr_lock,
    tr_lol,
    tr_lock_mag,
    tr_trk_use,
    tr_coast,
    regs_tr_lock,
    tr_lol_threshold,
    tr_lol_limit,
    regs_blw_on,
    regs_alt_blw_on,
    tr_slew_done,
    tr_seed_take,
    tr_loop_en,
    tr_live_hold,
    tr_sos,
    tr_post_run_q,
    tr_replay_q,
    tr_retimed_q,
    tr_retimed_pass_q,
    tr_int_s1,
    tr_err_sample,
    tr_beat,
    tr_eos,
    tr_beat_index,
    frc_slew_beat,
    frc_estimate_freeze,
    frc_ta_beat,
    regs_tr_switch,
    drift_pending,
    tr_retimed_start,
    frc_freq_seed_valid,
    tr_zps_en,
    tr_first_angle,
    tr_move_result,
    tr_phase,
    tr_live_move,
    regs_tr_freq,
    fdts_eq,
    fdts_ideal,
    fdts_sb
);

  `include "crb_defs.vh"

  localparam int ITP_STEP_MAX = 31;
  localparam int FREQ_LIMIT = CRB_TR_FREQ_LIMIT;
  localparam int FREQ_LIMIT_RETIMED = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam int GRID = 1 << (CRB_TR_DRIFT_SHIFT - 1);  // beats between candidate pairs

  input logic clk;
  input logic rst_n;
  input logic [CRB_PHASE_W-1:0] phase_word;
  input logic [CRB_PHASE_W-1:0] tr_itp_phase;
  input logic [CRB_FREQ_W-1:0] tr_freq;
  input logic tr_lock;
  input logic tr_lol;
  input logic [CRB_TR_MAG_W-1:0] tr_lock_mag;
  input logic tr_trk_use;
  input logic tr_coast;
  input logic [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  input logic [CRB_TR_MAG_W-1:0] tr_lol_threshold;
  input logic [CRB_FLT_LOL_LIMIT_W-1:0] tr_lol_limit;
  input logic regs_blw_on;
  input logic regs_alt_blw_on;
  input logic tr_slew_done;
  input logic tr_seed_take;
  input logic tr_loop_en;
  input logic tr_live_hold;
  input logic tr_sos;
  input logic tr_post_run_q;
  input logic tr_replay_q;
  input logic tr_retimed_q;
  input logic tr_retimed_pass_q;
  input logic [CRB_TR_ERR_W-1:0] tr_int_s1;
  input logic tr_err_sample;
  input logic tr_beat;
  input logic tr_eos;
  input logic [CRB_BEAT_IDX_W-1:0] tr_beat_index;
  input logic [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  input logic frc_estimate_freeze;
  input logic frc_ta_beat;
  input logic [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  input logic drift_pending;
  input logic tr_retimed_start;
  input logic frc_freq_seed_valid;
  input logic tr_zps_en;
  input logic tr_first_angle;
  input logic tr_move_result;
  input logic [CRB_PHASE_ACC_W-1:0] tr_phase;
  input logic [CRB_PHASE_ACC_W-1:0] tr_live_move;
  input logic [CRB_FREQ_W-1:0] regs_tr_freq;
  input logic [CRB_EQ_BUS_W-1:0] fdts_eq;
  input logic [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input logic [CRB_SB_W-1:0] fdts_sb;

  // CLOCKS SINCE RESET
  logic settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // The step is measured the shorter way round the 128-step circle.
  function automatic int distance(input logic [CRB_PHASE_W-1:0] from_word,
                                  input logic [CRB_PHASE_W-1:0] to_word);
    logic [CRB_PHASE_W-1:0] up;
    logic [CRB_PHASE_W-1:0] down;
    up   = to_word - from_word;
    down = from_word - to_word;
    return (up < down) ? int'(up) : int'(down);
  endfunction

  function automatic int magnitude(input logic [CRB_FREQ_W-1:0] value);
    int wide;
    wide = int'($signed(value));
    return (wide < 0) ? -wide : wide;
  endfunction

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // PHASE WORD
  a_slew :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q |-> distance(
      $past(phase_word), phase_word
  ) <= CRB_PHASE_SLEW);

  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q && tr_live_hold |=> $stable(
      phase_word
  ));

  // LIVE ACCUMULATOR WITH THE LOOP OFF
  // With zero-phase start on, a live sector start loads no TR_PHASE, so A
  // only adds TR_FREQ and the move.
  logic [CRB_PHASE_ACC_W-1:0] free_phase_next;
  assign free_phase_next = tr_phase + {{(CRB_PHASE_ACC_W - CRB_FREQ_W) {regs_tr_freq[CRB_FREQ_W-1]}},
                                       regs_tr_freq} + tr_live_move;

  a_zps_loop_off_no_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_q && !tr_loop_en && !$past(tr_loop_en) && tr_zps_en && !tr_live_hold |=>
      tr_phase == $past(free_phase_next));

  c_zps_loop_off_move :
  cover property (@(posedge clk) disable iff (!rst_n) !tr_loop_en && tr_live_move != '0);

  // REPLAY PHASE
  // The interpolator tells the wrap direction only from steps under a
  // quarter UI.
  a_itp_step :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q |-> distance(
      $past(tr_itp_phase), tr_itp_phase
  ) <= ITP_STEP_MAX);

  // The accumulator may still add F in the two clocks after a pass's last
  // beat, so the phase must stay at 0 only once the pass flag has been low
  // for three clocks.
  a_itp_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tr_retimed_pass_q && !$past(tr_retimed_pass_q) && !$past(tr_retimed_pass_q, 2) &&
      tr_itp_phase == '0 |=> tr_itp_phase == '0);

  // INTEGRATOR RANGE
  a_freq_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_loop_en && tr_int_s1 != '0 && !tr_sos |=> magnitude(
      tr_freq
  ) <= ($past(
      tr_retimed_q
  ) ? FREQ_LIMIT_RETIMED : FREQ_LIMIT));

  // RETIMED PASS WITHOUT A SEED
  // No detector error is used and F holds from the pass start until the
  // second pair's angle sets it.
  a_drift_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) drift_pending |-> !tr_err_sample);

  a_drift_freq_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_pending && $past(drift_pending) && $past(drift_pending, 2) && tr_loop_en && $past(tr_loop_en) &&
      !$past(tr_sos) |-> $stable(tr_freq));

  // The estimate starts only when two pairs 8 beats apart fit below
  // TR_SWITCH, which puts beat b + 10 below it.
  a_drift_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(drift_pending) |-> $past(tr_sos) && (int'(frc_slew_beat) + GRID + 3) * 8 <= int'(regs_tr_switch));

  // A pass without a seed whose pairs fit below TR_SWITCH estimates.
  a_drift_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_sos && tr_retimed_start && !frc_freq_seed_valid && !tr_eos &&
      (int'(frc_slew_beat) + GRID + 3) * 8 <= int'(regs_tr_switch) |=> drift_pending);

  a_drift_end :
  assert property (@(posedge clk) disable iff (!rst_n) tr_eos |=> !drift_pending);

  // PAIR SCHEDULE OF THE ESTIMATE
  // The checker keeps its own schedule. Every pair of adjacent beats from
  // b + 1 on is measured, and a pair is free when neither beat is frozen
  // for the estimate (frc_estimate_freeze, checked in crb_tr_drift_sva).
  // The first free pair makes the zero-phase-start move. The estimate is
  // made on the first free pair whose partner 16 pairs before is free or,
  // once no 16-beat estimate can land by beat TR_SWITCH / 8, whose partner
  // 8 pairs before is free along with the pairs 2 and 10 before (at the
  // last pair, the partner alone). It ends without a value at the pair ending at beat
  // TR_SWITCH / 8 - 1. A pass with no free pair up to its set point, pair
  // B - 12 or, when its first pair comes later, B - 9, takes that pair and
  // every measured pair before and after it as free. Each outcome follows
  // its pair's angle, three clocks after the freeze of its last beat
  // arrives.
  logic model_active;
  logic model_long;
  logic model_done;
  logic model_have_free;
  logic model_seen_frozen;
  logic model_forced;
  logic model_freeze_q;
  logic model_beat_q;
  int model_index_q;
  int model_long_last;
  int model_last;
  int model_first_pair;
  int model_set_point;
  logic [2*GRID-1:0] model_history_q;  // free flags of the pairs before, latest first
  logic [2:0] model_first_q;
  logic [2:0] model_apply_q;
  logic [2:0] model_quit_q;
  logic [2:0] model_frozen_line_q;
  int switch_beats;
  assign switch_beats = int'(regs_tr_switch) / 8;
  wire model_pair = tr_beat && !tr_sos && !tr_eos && model_active && !model_done &&
      int'(tr_beat_index) >= int'(frc_slew_beat) + 2;
  wire model_due = model_beat_q && !model_done;  // a pair's angle is ready
  wire model_own_free = model_due && !frc_estimate_freeze && !model_freeze_q;
  wire model_force = model_due && !model_own_free && !model_have_free &&
      model_index_q == model_set_point;
  wire model_taken = model_forced || model_force;
  wire model_pair_free = model_own_free || (model_due && model_taken);

  // Pairs e - 16, e - 8, e - 10 and e - 2 for the pair e now due
  wire model_far_free = model_history_q[2*GRID-1] ||
      (model_taken && model_index_q - 2 * GRID >= model_first_pair);
  wire model_near_free = model_history_q[GRID-1] ||
      (model_taken && model_index_q - GRID >= model_first_pair);
  wire model_step_near_free = model_history_q[GRID+1] ||
      (model_taken && model_index_q - GRID - 2 >= model_first_pair);
  wire model_step_free = model_history_q[1] || (model_taken && model_index_q - 2 >= model_first_pair);

  wire model_none_yet = !model_have_free && !model_pair_free;
  wire model_complete = model_pair_free && (model_far_free || (!model_long && model_near_free &&
      ((model_step_near_free && model_step_free) || model_index_q >= model_last)));
  wire model_give_up = model_due && !model_complete && model_index_q >= model_last;
  wire model_long_gone = model_due && (model_index_q >= model_long_last ||
      (model_none_yet && model_index_q + 2 * GRID >= model_long_last));

  // Reset and the sector start both begin the estimate model here.
  task automatic model_start(input logic active, input logic long_ok, input int long_last,
                             input int last, input int first_pair);
    model_active <= active;
    model_long <= long_ok;
    model_long_last <= long_last;
    model_last <= last;
    model_first_pair <= first_pair;
    model_set_point <= (first_pair <= long_last) ? long_last : last - GRID;
    model_done <= 1'b0;
    model_have_free <= 1'b0;
    model_seen_frozen <= 1'b0;
    model_forced <= 1'b0;
    model_beat_q <= 1'b0;
    model_history_q <= '0;
    model_first_q <= '0;
    model_apply_q <= '0;
    model_quit_q <= '0;
    model_frozen_line_q <= '0;
  endtask

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_start(1'b0, 1'b0, 0, 0, 0);
      model_freeze_q <= 1'b0;
      model_index_q  <= 0;
    end else begin
      model_freeze_q <= frc_estimate_freeze;
      model_beat_q <= model_pair;
      model_index_q <= int'(tr_beat_index);
      model_first_q <= {model_first_q[1:0], model_pair_free && !model_have_free && !tr_sos};
      model_apply_q <= {model_apply_q[1:0], model_complete && !tr_sos};
      model_quit_q <= {model_quit_q[1:0], model_give_up && !tr_sos};
      model_frozen_line_q <= {model_frozen_line_q[1:0], model_due && !model_pair_free && !tr_sos};
      if (tr_sos) begin
        model_start(
            tr_retimed_start && !frc_freq_seed_valid && !tr_eos &&
                (int'(frc_slew_beat) + GRID + 3) * 8 <= int'(regs_tr_switch),
            (int'(frc_slew_beat) + 30) * 8 <= int'(regs_tr_switch), switch_beats - 12,
            switch_beats - 1, int'(frc_slew_beat) + 2);
      end else begin
        if (model_due) begin
          model_history_q <= {model_history_q[2*GRID-2:0], model_pair_free};
          if (model_pair_free) model_have_free <= 1'b1;
          else model_seen_frozen <= 1'b1;
          if (model_force) model_forced <= 1'b1;
          if (model_complete || model_give_up) model_done <= 1'b1;
          if (model_long_gone) model_long <= 1'b0;
        end
        if (model_apply_q[2] || model_quit_q[2] || tr_eos) begin
          model_active <= 1'b0;
        end

        // An outcome still scheduled when the pass ends is dropped with the
        // estimate, and the pair that ends with the pass's last beat is never
        // measured.
        if (tr_eos) begin
          model_first_q <= '0;
          model_apply_q <= '0;
          model_quit_q <= '0;
        end
      end
    end
  end

  a_drift_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q |-> model_active == drift_pending);

  // The first free pair and the estimate move the phase, and neither a
  // frozen pair nor an estimate that ends without a value does.
  a_drift_first_move :
  assert property (@(posedge clk) disable iff (!rst_n) model_first_q[2] && !tr_sos |-> tr_move_result);

  // The schedule starts from the second move, so the detector windows stay
  // shut while the estimate is pending.
  a_drift_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) drift_pending |-> !tr_post_run_q);

  a_drift_second_move :
  assert property (@(posedge clk) disable iff (!rst_n) model_apply_q[2] && !tr_sos |-> tr_move_result);

  a_drift_quit_still :
  assert property (@(posedge clk) disable iff (!rst_n) model_quit_q[2] && !tr_sos |-> !tr_move_result);

  // An estimate made after a frozen pair, the case that moves the pairs on
  c_drift_fallback :
  cover property (@(posedge clk) disable iff (!rst_n) model_complete && model_seen_frozen && !tr_sos);

  // An estimate from pairs that the pass's own faults froze
  c_drift_forced :
  cover property (@(posedge clk) disable iff (!rst_n) model_complete && model_taken && !tr_sos);

  a_drift_freeze_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      model_frozen_line_q[2] && !tr_sos && !$past(tr_sos) && !$past(tr_sos, 2) |-> !tr_move_result);

  // ZERO-PHASE START OF A RETIMED PASS
  // With ZPS_EN set the first pair's angle moves the replay accumulator at
  // once.
  a_retimed_first_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_retimed_q && tr_zps_en && tr_first_angle && !tr_sos |-> tr_move_result);

  c_drift_pass :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(drift_pending) && tr_retimed_pass_q);

  // LOCK FLAGS
  a_lock_restart :
  assert property (@(posedge clk) disable iff (!rst_n) tr_sos |=> !tr_lock && !tr_lol);

  a_lock_needs_loop :
  assert property (@(posedge clk) disable iff (!rst_n) !tr_loop_en |=> !tr_lock && !tr_lol);

  a_lol_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tr_lol && !tr_sos && tr_loop_en |=> tr_lol);

  // THRESHOLD RULE
  // The average and the arming are rebuilt from the specification. Once
  // armed, the rule stays armed through a timing freeze until the next
  // sector starts or the error of an asperity beat disarms it. The asperity
  // flag of a beat arrives one clock after the beat and its tracking error
  // 13 clocks after it.
  localparam int FLAG_TO_ERROR = 12;

  logic [CRB_TR_MAG_W+4:0] lol_avg_q;
  int lol_run_q;
  logic lol_armed_q;
  logic [FLAG_TO_ERROR-1:0] ta_line_q;
  wire ta_error = ta_line_q[FLAG_TO_ERROR-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_line_q <= '0;
    end else begin
      ta_line_q <= {ta_line_q[FLAG_TO_ERROR-2:0], frc_ta_beat};
    end
  end

  wire lock_restart = tr_sos || !tr_loop_en;
  wire [CRB_TR_MAG_W+4:0] lol_avg_next = $unsigned(
      $signed(lol_avg_q) + ($signed({1'b0, tr_lock_mag, 4'b0} - lol_avg_q) >>> 4)
  );
  wire [CRB_TR_MAG_W-1:0] lol_mean = lol_avg_next[4+:CRB_TR_MAG_W];
  wire lol_arm_good = lol_mean <= (regs_tr_lock[CRB_TR_MAG_W-1:0] >> 1);
  wire lol_tracking = tr_err_sample && tr_trk_use;
  wire [CRB_TR_LOCK_COUNT_W:0] lol_run_min =
      {regs_tr_lock[CRB_TR_LOCK_COUNT_LSB+:CRB_TR_LOCK_COUNT_W], 1'b0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_avg_q   <= '0;
      lol_run_q   <= 0;
      lol_armed_q <= 1'b0;
    end else if (lock_restart) begin
      lol_avg_q   <= '0;
      lol_run_q   <= 0;
      lol_armed_q <= 1'b0;
    end else begin
      if (tr_err_sample) lol_avg_q <= lol_avg_next;
      if (ta_error) begin
        lol_run_q   <= 0;
        lol_armed_q <= 1'b0;
      end else if (tr_coast) begin
        lol_run_q <= 0;
      end else if (lol_tracking) begin
        lol_run_q <= lol_arm_good ? lol_run_q + 1 : 0;
        if (lol_arm_good && lol_run_q + 1 >= int'(lol_run_min)) lol_armed_q <= 1'b1;
      end
    end
  end

  wire lol_by_threshold = lol_armed_q && !ta_error && lol_tracking && lol_mean > tr_lol_threshold;

  // ACQUISITION LIMIT
  // Judged at the beat with index FLT_LOL[31:16], and again at the beat that
  // many beats after the last asperity beat of the sector.
  int  ta_after_q;  // beats at the front-end output since the last asperity beat, 0 for none
  int  ta_after;

  always_comb begin
    if (frc_ta_beat) ta_after = 1;
    else if (ta_after_q != 0) ta_after = ta_after_q + 1;
    else ta_after = 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_after_q <= 0;
    end else if (tr_sos) begin
      ta_after_q <= 0;
    end else if (frc_ta_beat || tr_beat) begin
      ta_after_q <= ta_after;
    end
  end

  // The limit at its beat index applies only to a sector with no asperity
  // beat so far. The repeat after the last asperity beat applies otherwise.
  wire lol_limit_index = int'(tr_beat_index) == int'(tr_lol_limit);
  wire lol_by_limit = tr_beat && !tr_sos && !tr_lock &&
      ((lol_limit_index && ta_after == 0) || (ta_after != 0 && ta_after == int'(tr_lol_limit)));

  // SWING RULE
  // Per beat, the sum over lanes of min(255, |e(k) - e(k-1)|) with e = y - d
  // and index -1 being lane 7 of the clock before, and the sum of |d(k)|.
  // Both are rebuilt from the tentative detector's output and delayed with
  // the beat's fault flag to the clock of its tracking error. The swing
  // average S takes 2 fraction bits, the level average L 4, and L holds
  // while the rule is armed. The error of a flagged beat or of a beat with
  // the asperity fault active is not judged and restarts the counts like a
  // coast. Neither disarms the rule. The count goes up by one for each
  // judged error with 16 S > 7 L and down by one otherwise, between 0 and
  // 16. No declaration is made in the 50 tracking errors that follow the
  // error of an asperity beat (96 with the baseline loop of the pass off).
  localparam int SUM_DELAY = 3;
  localparam int SWING_RUN = 16;
  localparam int TAIL_WINDOW_BLW = 50;
  localparam int TAIL_WINDOW_OPEN = 96;

  logic signed [CRB_EQ_W-1:0] last_y_q;
  logic signed [CRB_EQ_W-1:0] last_d_q;
  int swing_beat;
  int level_beat;

  always_comb begin
    int e_before;
    int e_now;
    int step;
    swing_beat = 0;
    level_beat = 0;
    e_before = int'(last_y_q) - int'(last_d_q);
    for (int k = 0; k < CRB_LANES; k++) begin
      e_now = int'($signed(fdts_eq[k*CRB_EQ_W+:CRB_EQ_W])) -
          int'($signed(fdts_ideal[k*CRB_EQ_W+:CRB_EQ_W]));
      step = (e_now > e_before) ? e_now - e_before : e_before - e_now;
      swing_beat += (step > 255) ? 255 : step;
      level_beat += (fdts_ideal[k*CRB_EQ_W+CRB_EQ_W-1]) ?
          -int'($signed(fdts_ideal[k*CRB_EQ_W+:CRB_EQ_W])) :
          int'($signed(fdts_ideal[k*CRB_EQ_W+:CRB_EQ_W]));
      e_before = e_now;
    end
  end

  int swing_line_q[SUM_DELAY];
  int level_line_q[SUM_DELAY];
  logic [SUM_DELAY-1:0] flag_line_q;

  always_ff @(posedge clk) begin
    last_y_q <= $signed(fdts_eq[(CRB_LANES-1)*CRB_EQ_W+:CRB_EQ_W]);
    last_d_q <= $signed(fdts_ideal[(CRB_LANES-1)*CRB_EQ_W+:CRB_EQ_W]);
    swing_line_q[0] <= swing_beat;
    level_line_q[0] <= level_beat;
    for (int k = 1; k < SUM_DELAY; k++) begin
      swing_line_q[k] <= swing_line_q[k-1];
      level_line_q[k] <= level_line_q[k-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_line_q <= '0;
    end else begin
      flag_line_q <= {flag_line_q[SUM_DELAY-2:0], fdts_sb[CRB_SB_VALID] & fdts_sb[CRB_SB_FAULT]};
    end
  end

  wire swing_flagged = flag_line_q[SUM_DELAY-1];
  wire swing_skipped = lol_tracking && (swing_flagged || ta_error);
  wire swing_judged = lol_tracking && !swing_skipped;
  int swing_avg_q;
  int level_avg_q;
  int swing_count_q;
  int swing_run_q;
  logic swing_armed_q;
  int tail_errors_q;
  logic tail_seen_q;  // an asperity error in this sector
  logic swing_tail;
  int tail_window;
  int swing_avg_next;
  int level_used;
  int swing_run_next;
  logic swing_high;
  logic swing_low;

  always_comb begin
    swing_avg_next = swing_avg_q + ((swing_line_q[SUM_DELAY-1] * 4 - swing_avg_q) >>> 2);
    level_used = swing_armed_q ? level_avg_q :
        level_avg_q + ((level_line_q[SUM_DELAY-1] * 16 - level_avg_q) >>> 4);
    swing_high = 64 * swing_avg_next > 7 * level_used;
    swing_low = 16 * swing_avg_next <= level_used;
    tail_window = (tr_replay_q ? regs_alt_blw_on : regs_blw_on) ? TAIL_WINDOW_BLW : TAIL_WINDOW_OPEN;
    swing_tail = tail_errors_q < tail_window;
    swing_run_next = swing_high ? ((swing_run_q >= SWING_RUN) ? SWING_RUN : swing_run_q + 1) :
        ((swing_run_q == 0) ? 0 : swing_run_q - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swing_avg_q <= 0;
      level_avg_q <= 0;
      swing_count_q <= 0;
      swing_run_q <= 0;
      swing_armed_q <= 1'b0;
      tail_errors_q <= TAIL_WINDOW_OPEN;
      tail_seen_q <= 1'b0;
    end else if (lock_restart) begin
      tail_errors_q <= TAIL_WINDOW_OPEN;
      tail_seen_q <= 1'b0;
      swing_avg_q <= 0;
      level_avg_q <= 0;
      swing_count_q <= 0;
      swing_run_q <= 0;
      swing_armed_q <= 1'b0;
    end else begin
      if (swing_judged) begin
        swing_avg_q <= swing_avg_next;
        level_avg_q <= level_used;
      end
      if (tr_coast || swing_skipped) begin
        swing_count_q <= 0;
        swing_run_q <= 0;
      end else if (swing_judged) begin
        swing_count_q <= swing_low ? swing_count_q + 1 : 0;
        swing_run_q <= swing_armed_q ? swing_run_next : 0;
        if (swing_low && swing_count_q + 1 >= int'(lol_run_min)) swing_armed_q <= 1'b1;
      end
      if (ta_error) tail_seen_q <= 1'b1;
      if (ta_error) tail_errors_q <= 0;
      else if (lol_tracking && swing_tail) tail_errors_q <= tail_errors_q + 1;
    end
  end

  // FLT_LOL[15:0] = 0xFFFF turns the swing rule off with the threshold rule.
  wire lol_by_swing = swing_armed_q && swing_judged && !swing_tail && swing_run_next >= SWING_RUN &&
      tr_lol_threshold != '1;

  a_lol_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && lol_by_threshold |=> tr_lol);

  a_lol_swing :
  assert property (@(posedge clk) disable iff (!rst_n) !lock_restart && lol_by_swing |=> tr_lol);

  a_lol_limit :
  assert property (@(posedge clk) disable iff (!rst_n) !lock_restart && lol_by_limit |=> tr_lol);

  a_lol_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && !tr_lol && !lol_by_threshold && !lol_by_limit && !lol_by_swing |=> !tr_lol);

  // SLEW DONE
  a_slew_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tr_slew_done |=> !tr_slew_done);

  a_slew_done_live :
  assert property (@(posedge clk) disable iff (!rst_n) tr_slew_done |-> !tr_replay_q);

  // FREQUENCY SEED
  // At most one take per live sector, from a sector whose loop is enabled.
  logic seed_taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_taken_q <= 1'b0;
    end else if (tr_sos) begin
      seed_taken_q <= 1'b0;
    end else if (tr_seed_take) begin
      seed_taken_q <= 1'b1;
    end
  end

  a_seed_once :
  assert property (@(posedge clk) disable iff (!rst_n) tr_seed_take |-> !seed_taken_q);

  a_seed_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_seed_take |-> settled_q && $past(!tr_replay_q && tr_loop_en && !tr_sos));

  c_seed :
  cover property (@(posedge clk) disable iff (!rst_n) tr_seed_take);

  c_slew_done :
  cover property (@(posedge clk) disable iff (!rst_n) tr_slew_done);

  c_lock :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tr_lock));

  c_lol :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(tr_lol));

  c_lol_swing :
  cover property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && lol_by_swing && !lol_by_threshold && !tr_lol);

  c_lol_disarm :
  cover property (@(posedge clk) disable iff (!rst_n) lol_armed_q && ta_error && !lock_restart);

  // A count that reached 16 inside the window declares as the window closes.
  c_lol_swing_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && lol_by_swing && tail_seen_q && swing_run_q >= SWING_RUN &&
      $past(swing_tail) && !tr_lol);

  // A swing that dips below the threshold now and then still declares.
  c_lol_swing_dip :
  cover property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && swing_armed_q && swing_judged && !swing_high && swing_run_q >= 8 ##1
      (!lol_by_swing [* 1: $]) ##1 lol_by_swing && !tr_lol);

  // An asperity before the limit beat holds the limit back.
  c_lol_limit_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !lock_restart && tr_beat && !tr_sos && !tr_lock && lol_limit_index && ta_after != 0 &&
      ta_after != int'(tr_lol_limit));

  c_itp_move :
  cover property (@(posedge clk) disable iff (!rst_n) tr_itp_phase != $past(tr_itp_phase));

  /* verilator lint_on SYNCASYNCNET */

endmodule
