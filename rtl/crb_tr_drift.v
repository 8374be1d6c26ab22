// Frequency of a retimed pass without a seed, from the preamble drift between two phase measurements.
module crb_tr_drift (
    clk,
    rst_n,
    drift_start,
    drift_stop,
    drift_enable,
    drift_first_beat,
    drift_switch_beats,
    drift_result,
    drift_angle,
    drift_free,
    drift_record,
    drift_pending,
    drift_accept,
    drift_quit,
    drift_apply,
    drift_freq,
    drift_aim
);

  `include "crb_defs.vh"

  parameter PAIR_BEATS = 16;  // distance between the pairs

  localparam RECORD_W = CRB_PHASE_W + 1;  // two applied phases
  localparam SHORT_BEATS = PAIR_BEATS >> 1;
  localparam END_W = CRB_BEAT_IDX_W + 1;
  localparam COUNT_W = $clog2(PAIR_BEATS + 1);

  // Pairs measured before the one due that put each partner in the history
  localparam [COUNT_W-1:0] COUNT_FAR = PAIR_BEATS;
  localparam [COUNT_W-1:0] COUNT_NEAR = SHORT_BEATS;
  localparam [COUNT_W-1:0] COUNT_STEP = 2;
  localparam [COUNT_W-1:0] COUNT_STEP_NEAR = SHORT_BEATS + 2;

  // The second move reaches the samples 12 beats after the second pair's
  // last beat.
  localparam [END_W-1:0] MOVE_BEATS = 12;
  localparam [END_W-1:0] SHORT_END = 1;

  // A drift of 2^-10 UI over 16 beats is 2^9 in 2^-16 steps per clock.
  localparam NEGATED_W = CRB_TR_ANGLE_W + 1;
  localparam SCALED_W = CRB_FREQ_W + 1;
  localparam FREQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W - CRB_TR_DRIFT_SHIFT;
  localparam [SCALED_W-1:0] FREQ_MAX = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam [SCALED_W-1:0] FREQ_MIN = -FREQ_MAX;

  // The lead is the drift until the new F acts, 25/32 d for a pair 12.5
  // clocks ahead of it.
  localparam LEAD_W = CRB_TR_ANGLE_W + 7;
  localparam LEAD_SHIFT = 5;

  input wire clk;
  input wire rst_n;
  input wire drift_start;
  input wire drift_stop;
  input wire drift_enable;
  input wire [CRB_BEAT_IDX_W-1:0] drift_first_beat;
  input wire [CRB_BEAT_IDX_W-1:0] drift_switch_beats;
  input wire drift_result;
  input wire [CRB_TR_ANGLE_W-1:0] drift_angle;
  input wire drift_free;  // neither beat of the pair frozen
  input wire [RECORD_W-1:0] drift_record;  // sum of the two applied phases
  output reg drift_pending;
  output wire drift_accept;
  output wire drift_quit;
  output wire drift_apply;
  output wire [CRB_FREQ_W-1:0] drift_freq;
  output wire [CRB_TR_ANGLE_W-1:0] drift_aim;

  // SCHEDULE
  // Every pair of adjacent beats from b + 1 on is measured up to the last
  // one below TR_SWITCH. A pair can complete the estimate over 16 beats at
  // any time, and over 8 beats only once no 16-beat estimate can move the
  // phase by beat TR_SWITCH / 8, which is from the start in a pass too short
  // for it. A pass that reaches its set point with no free pair takes every
  // pair it measures as free from then on.
  wire [END_W-1:0] drift_switch = {1'b0, drift_switch_beats};
  wire [END_W-1:0] drift_long_end = {1'b0, drift_first_beat} + PAIR_BEATS + 1 + MOVE_BEATS;

  // The last pairs are kept from the sector start, because a path from the
  // TR_SWITCH port through the estimate to the replay accumulator misses
  // setup. The active TR_SWITCH cannot change while a sector is in flight.
  reg [END_W-1:0] drift_long_last_q;
  reg [END_W-1:0] drift_last_q;

  reg drift_long_q;  // a 16-beat estimate can still move the phase in time
  reg drift_have_free_q;
  reg drift_forced_q;  // every measured pair taken as free
  reg [COUNT_W-1:0] drift_count_q;  // pairs measured, up to PAIR_BEATS
  reg [END_W-1:0] drift_beat_q;  // last beat of the pair whose angle is due
  wire drift_own = drift_pending & drift_result;
  wire drift_none_yet = ~drift_have_free_q & ~drift_free;
  wire drift_long_gone = (drift_beat_q >= drift_long_last_q) |
      (drift_none_yet & (drift_beat_q + PAIR_BEATS >= drift_long_last_q));
  wire drift_due = drift_beat_q >= drift_last_q;

  // SET POINT
  // It is pair B - 12, the last whose 16-beat second move reaches beat B,
  // or pair B - 9 in a pass that starts after B - 12. The pairs then carry
  // the bias of the faults that froze them, which cancels in the drift as
  // far as it repeats, and tracking pulls in what is left of the phase.
  wire drift_set_point = (drift_beat_q == drift_long_last_q) |
      (drift_beat_q + SHORT_BEATS >= drift_last_q);
  wire drift_force = drift_none_yet & drift_set_point;
  wire drift_forced = drift_forced_q | drift_force;
  wire drift_pair_free = drift_free | drift_forced;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_pending <= 1'b0;
      drift_long_q <= 1'b0;
      drift_have_free_q <= 1'b0;
      drift_forced_q <= 1'b0;
      drift_count_q <= {COUNT_W{1'b0}};
      drift_beat_q <= {END_W{1'b0}};
      drift_long_last_q <= {END_W{1'b0}};
      drift_last_q <= {END_W{1'b0}};
    end else if (drift_start) begin
      drift_pending <= drift_enable & ~drift_stop;
      drift_long_q <= drift_long_end <= drift_switch;
      drift_have_free_q <= 1'b0;
      drift_forced_q <= 1'b0;
      drift_count_q <= {COUNT_W{1'b0}};
      drift_beat_q <= {1'b0, drift_first_beat} + 1'b1;
      drift_long_last_q <= drift_switch - MOVE_BEATS;
      drift_last_q <= drift_switch - SHORT_END;
    end else begin
      if (drift_stop || drift_quit || drift_apply) begin
        drift_pending <= 1'b0;
      end
      if (drift_own) begin
        drift_beat_q <= drift_beat_q + 1'b1;
        drift_have_free_q <= drift_have_free_q | drift_pair_free;
        drift_forced_q <= drift_forced;
        if (drift_count_q != COUNT_FAR) begin
          drift_count_q <= drift_count_q + 1'b1;
        end
        if (drift_long_gone) begin
          drift_long_q <= 1'b0;
        end
      end
    end
  end

  // The first free pair makes the zero-phase-start move.
  assign drift_accept = drift_own & drift_pair_free & ~drift_have_free_q;

  // HISTORY
  // Each pair keeps its phase without the phase applied to it, and whether
  // it is free, for PAIR_BEATS pairs.
  localparam ENTRY_W = CRB_TR_ANGLE_W + 1;

  wire [CRB_TR_ANGLE_W-1:0] drift_applied = {drift_record, 2'b00};
  wire [CRB_TR_ANGLE_W-1:0] drift_unapplied = drift_angle - drift_applied;
  reg [PAIR_BEATS*ENTRY_W-1:0] drift_history_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_history_q <= {(PAIR_BEATS * ENTRY_W) {1'b0}};
    end else if (drift_start) begin
      drift_history_q <= {(PAIR_BEATS * ENTRY_W) {1'b0}};
    end else if (drift_own) begin
      drift_history_q <= {drift_history_q[(PAIR_BEATS-1)*ENTRY_W-1:0], drift_pair_free, drift_unapplied};
    end
  end

  // An 8-beat estimate adds the drifts of this pair and of the pair two
  // before it, each from its partner 8 pairs before, which halves the noise
  // of one 8-beat drift, and scales the sum as a 16-beat drift. Only the
  // last pair may take its own drift alone, doubled.
  wire [ENTRY_W-1:0] drift_far = drift_history_q[(PAIR_BEATS-1)*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] drift_near = drift_history_q[(SHORT_BEATS-1)*ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] drift_step = drift_history_q[ENTRY_W+:ENTRY_W];
  wire [ENTRY_W-1:0] drift_step_near = drift_history_q[(SHORT_BEATS+1)*ENTRY_W+:ENTRY_W];

  // A forced pass takes every pair of the history that was measured as
  // free, those before the set point too.
  wire drift_far_free = drift_far[CRB_TR_ANGLE_W] | (drift_forced & (drift_count_q >= COUNT_FAR));
  wire drift_near_taken = drift_near[CRB_TR_ANGLE_W] | (drift_forced & (drift_count_q >= COUNT_NEAR));
  wire drift_step_taken = drift_step[CRB_TR_ANGLE_W] | (drift_forced & (drift_count_q >= COUNT_STEP));
  wire drift_step_near_taken = drift_step_near[CRB_TR_ANGLE_W] |
      (drift_forced & (drift_count_q >= COUNT_STEP_NEAR));
  wire drift_step_free = drift_step_taken &
      drift_step_near_taken & ~drift_long_q;
  wire drift_alone = ~drift_step_free & drift_due;
  wire drift_near_free = drift_near_taken & ~drift_long_q & (drift_step_free | drift_due);

  // END OF THE ESTIMATE
  // The estimate completes on the first free pair with free partners, over
  // 16 beats if the pair 16 before it is free. It ends without a value at
  // the last pair.
  wire drift_measure = drift_own & drift_pair_free & (drift_far_free | drift_near_free);
  wire drift_measure_long = drift_far_free;
  wire [CRB_TR_ANGLE_W-1:0] drift_other = drift_alone ? drift_unapplied : drift_step[CRB_TR_ANGLE_W-1:0];
  wire [CRB_TR_ANGLE_W-1:0] drift_other_near = drift_alone ? drift_near[CRB_TR_ANGLE_W-1:0] :
      drift_step_near[CRB_TR_ANGLE_W-1:0];
  wire [CRB_TR_ANGLE_W-1:0] drift_short_change = drift_other - drift_other_near -
      drift_near[CRB_TR_ANGLE_W-1:0];
  wire [CRB_TR_ANGLE_W-1:0] drift_reference = drift_measure_long ? drift_far[CRB_TR_ANGLE_W-1:0] :
      -drift_short_change;

  assign drift_apply = drift_measure;
  assign drift_quit  = drift_own & ~drift_measure & drift_due;

  // DRIFT
  wire [CRB_TR_ANGLE_W-1:0] drift_phase_change = drift_unapplied - drift_reference;

  // FREQUENCY
  // A phase that rises samples ever later, so F takes the opposite sign.
  wire [NEGATED_W-1:0] drift_negated = -{drift_phase_change[CRB_TR_ANGLE_W-1], drift_phase_change};
  wire [SCALED_W-1:0] drift_scaled = {
    {(SCALED_W - NEGATED_W - FREQ_SHIFT) {drift_negated[NEGATED_W-1]}},
    drift_negated,
    {FREQ_SHIFT{1'b0}}
  };
  wire [SCALED_W-1:0] drift_rate = drift_scaled;
  wire drift_high = $signed(drift_rate) > $signed(FREQ_MAX);
  wire drift_low = $signed(drift_rate) < $signed(FREQ_MIN);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] drift_clamped = drift_high ? FREQ_MAX : drift_low ? FREQ_MIN : drift_rate;
  /* verilator lint_on UNUSEDSIGNAL */

  // PHASE LEAD
  wire [LEAD_W-1:0] drift_wide = {
    {(LEAD_W - CRB_TR_ANGLE_W) {drift_phase_change[CRB_TR_ANGLE_W-1]}}, drift_phase_change
  };
  wire [LEAD_W-1:0] drift_multiple = (drift_wide << 4) + (drift_wide << 3) + drift_wide;
  wire [LEAD_W-1:0] drift_travel = drift_multiple;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] drift_ahead = $unsigned($signed(drift_travel) >>> LEAD_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRB_TR_ANGLE_W-1:0] drift_lead = drift_ahead[CRB_TR_ANGLE_W-1:0];

  // AIM
  // The second move aims at the preamble phase that the second pair would
  // show at phase 0 when the new F starts to act.
  assign drift_freq = drift_clamped[CRB_FREQ_W-1:0];
  assign drift_aim  = drift_unapplied + drift_lead;

endmodule
