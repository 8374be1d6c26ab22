// Frequency of a retimed pass without a seed, from the preamble drift between two phase measurements.
module crb_tr_drift (
    clk,
    rst_n,
    drift_start,
    drift_stop,
    drift_enable,
    drift_first_beat,
    drift_switch_beats,
    drift_beat,
    drift_beat_low,
    drift_measured,
    drift_pair_end,
    drift_frozen,
    drift_phase,
    drift_result,
    drift_angle,
    drift_pending,
    drift_pair_beat,
    drift_own,
    drift_accept,
    drift_quit,
    drift_apply,
    drift_freq,
    drift_aim
);

  `include "crb_defs.vh"

  parameter PAIR_BEATS = 16;  // long distance between the pairs

  localparam RECORD_W = CRB_PHASE_W + 1;  // two applied phases
  localparam ROW_SHIFT = 2;  // the interpolator reads the table at 1/32 UI

  // Candidate pairs lie on a grid of half the long pair distance from the
  // first beat after the slew beat.
  localparam GRID_SHIFT = CRB_TR_DRIFT_SHIFT - 1;
  localparam [CRB_BEAT_IDX_W-1:0] GRID_BEATS = PAIR_BEATS >> 1;
  localparam [GRID_SHIFT-1:0] ITP_LEAD = CRB_TR_ITP_LEAD;
  localparam ROOM_W = CRB_BEAT_IDX_W + 1;
  localparam [ROOM_W-1:0] ROOM = PAIR_BEATS + 2;  // the next pair and its own partner

  // The long distance is taken only when the first beat sampled after a
  // one-clock second move, 13 beats after the second pair's first beat, is
  // still below TR_SWITCH. Otherwise tracking starts on a phase that still
  // drifts at the whole offset.
  localparam MOVE_BEATS = 13;
  localparam [ROOM_W-1:0] LONG_ROOM = PAIR_BEATS + MOVE_BEATS + 1;

  // Roles of a measured pair
  localparam ROLE_W = 2;
  localparam [ROLE_W-1:0] ROLE_SKIP = 0;
  localparam [ROLE_W-1:0] ROLE_FIRST = 1;
  localparam [ROLE_W-1:0] ROLE_SPARE = 2;
  localparam [ROLE_W-1:0] ROLE_LAST = 3;

  // A drift of 2^-10 UI over 16 beats is 2^9 in 2^-16 steps per clock, and
  // over 8 beats 2^10.
  localparam NEGATED_W = CRB_TR_ANGLE_W + 1;
  localparam SCALED_W = CRB_FREQ_W + 1;
  localparam FREQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W - CRB_TR_DRIFT_SHIFT;
  localparam [SCALED_W-1:0] FREQ_MAX = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam [SCALED_W-1:0] FREQ_MIN = -FREQ_MAX;

  // The lead is the drift until the new F acts, 25/32 d for a pair 12.5
  // clocks ahead of it and 35/32 d for the spare pair 17.5 clocks ahead,
  // both doubled for the 8-beat distance.
  localparam LEAD_W = CRB_TR_ANGLE_W + 7;
  localparam LEAD_SHIFT = 5;

  input wire clk;
  input wire rst_n;
  input wire drift_start;
  input wire drift_stop;
  input wire drift_enable;
  input wire [CRB_BEAT_IDX_W-1:0] drift_first_beat;
  input wire [CRB_BEAT_IDX_W-1:0] drift_switch_beats;
  input wire drift_beat;
  input wire [GRID_SHIFT-1:0] drift_beat_low;  // beat index modulo the grid
  input wire drift_measured;
  input wire drift_pair_end;
  input wire drift_frozen;
  input wire [CRB_PHASE_W-1:0] drift_phase;
  input wire drift_result;
  input wire [CRB_TR_ANGLE_W-1:0] drift_angle;
  output reg drift_pending;
  output reg [CRB_BEAT_IDX_W-1:0] drift_pair_beat;
  output wire drift_own;
  output wire drift_accept;
  output wire drift_quit;
  output wire drift_apply;
  output wire [CRB_FREQ_W-1:0] drift_freq;
  output wire [CRB_TR_ANGLE_W-1:0] drift_aim;

  // FREEZE ON A MEASURED BEAT
  // A freeze on either beat drops the pair at its second beat.
  reg drift_frozen_q;

  wire drift_drop;
  assign drift_drop = drift_pending & drift_pair_end & (drift_frozen_q | drift_frozen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_frozen_q <= 1'b0;
    end else if (drift_start || drift_pair_end) begin
      drift_frozen_q <= 1'b0;
    end else if (drift_measured && drift_frozen) begin
      drift_frozen_q <= 1'b1;
    end
  end

  // PAIR SCHEDULE
  // The first pair is the first one that is not frozen and leaves room for a
  // partner 8 beats on. The partner is 16 beats on when its move still lands
  // below TR_SWITCH, and the pair between them is then kept as a spare.
  reg drift_have_first_q;
  reg drift_long_q;
  reg drift_spare_due_q;
  reg drift_spare_ok_q;
  wire drift_pair_done = drift_pending & drift_pair_end;
  wire drift_room = {1'b0, drift_pair_beat} + ROOM <= {1'b0, drift_switch_beats};
  wire drift_room_long = {1'b0, drift_pair_beat} + LONG_ROOM <= {1'b0, drift_switch_beats};
  wire drift_last = drift_have_first_q & ~drift_spare_due_q;
  wire drift_fallback = drift_drop & drift_last & drift_spare_ok_q;

  assign drift_quit = drift_drop & (drift_have_first_q ? drift_last & ~drift_spare_ok_q : ~drift_room);

  reg [ROLE_W-1:0] drift_role;

  always @(*) begin
    if (drift_drop) begin
      drift_role = ROLE_SKIP;
    end else if (!drift_have_first_q) begin
      drift_role = ROLE_FIRST;
    end else if (drift_spare_due_q) begin
      drift_role = ROLE_SPARE;
    end else begin
      drift_role = ROLE_LAST;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_pending <= 1'b0;
      drift_pair_beat <= {CRB_BEAT_IDX_W{1'b0}};
      drift_have_first_q <= 1'b0;
      drift_long_q <= 1'b0;
      drift_spare_due_q <= 1'b0;
      drift_spare_ok_q <= 1'b0;
    end else if (drift_start) begin
      drift_pending <= drift_enable & ~drift_stop;
      drift_pair_beat <= drift_first_beat;
      drift_have_first_q <= 1'b0;
      drift_long_q <= 1'b0;
      drift_spare_due_q <= 1'b0;
      drift_spare_ok_q <= 1'b0;
    end else begin
      if (drift_stop || drift_quit || drift_apply) begin
        drift_pending <= 1'b0;
      end
      if (drift_pair_done) begin
        drift_pair_beat <= drift_pair_beat + GRID_BEATS;
        if (!drift_have_first_q) begin
          drift_have_first_q <= ~drift_drop;
          drift_long_q <= drift_room_long;
          drift_spare_due_q <= drift_room_long;
        end else if (drift_spare_due_q) begin
          drift_spare_due_q <= 1'b0;
          drift_spare_ok_q <= ~drift_drop;
        end
      end
    end
  end

  // PAIR IN FLIGHT
  // The role of a pair is fixed at its second beat and follows its angle
  // through the CORDIC.
  reg drift_flight_q;
  reg [ROLE_W-1:0] drift_flight_role_q;

  assign drift_own = drift_result & drift_flight_q;
  assign drift_accept = drift_own & (drift_flight_role_q == ROLE_FIRST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_flight_q <= 1'b0;
      drift_flight_role_q <= ROLE_SKIP;
    end else if (drift_start) begin
      drift_flight_q <= 1'b0;
      drift_flight_role_q <= ROLE_SKIP;
    end else if (drift_pair_done) begin
      drift_flight_q <= 1'b1;
      drift_flight_role_q <= drift_role;
    end else if (drift_result) begin
      drift_flight_q <= 1'b0;
    end
  end

  // APPLIED PHASE
  // The phase applied to a beat leaves the accumulator six clocks ahead of
  // it, so each pair's record is taken on the grid six beats early and kept
  // at its second beat.
  reg [RECORD_W-1:0] drift_applied_q;
  reg [RECORD_W-1:0] drift_pair_applied_q;
  wire [GRID_SHIFT-1:0] drift_slot = drift_beat_low + ITP_LEAD -
      drift_first_beat[GRID_SHIFT-1:0];
  wire [RECORD_W-1:0] drift_row_phase = {
    drift_phase[CRB_PHASE_W-1], drift_phase[CRB_PHASE_W-1:ROW_SHIFT], {ROW_SHIFT{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_applied_q <= {RECORD_W{1'b0}};
      drift_pair_applied_q <= {RECORD_W{1'b0}};
    end else begin
      if (drift_beat && drift_slot == 0) begin
        drift_applied_q <= drift_row_phase;
      end else if (drift_beat && drift_slot == 1) begin
        drift_applied_q <= drift_applied_q + drift_row_phase;
      end
      if (drift_pair_done) begin
        drift_pair_applied_q <= drift_applied_q;
      end
    end
  end

  // FIRST PAIR
  reg [CRB_TR_ANGLE_W-1:0] drift_reference_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_reference_q <= {CRB_TR_ANGLE_W{1'b0}};
    end else if (drift_pending && drift_accept) begin
      drift_reference_q <= drift_angle;
    end
  end

  // DRIFT
  // The record holds twice the mean applied phase in steps, which is four
  // times it in 2^-10 UI. The first pair is always read before any move.
  wire drift_measure = drift_pending & drift_own &
      ((drift_flight_role_q == ROLE_SPARE) | (drift_flight_role_q == ROLE_LAST));
  wire drift_measure_long = drift_long_q & (drift_flight_role_q == ROLE_LAST);
  wire [CRB_TR_ANGLE_W-1:0] drift_applied = {drift_pair_applied_q, 2'b00};
  wire [CRB_TR_ANGLE_W-1:0] drift_phase_change = drift_angle - drift_reference_q - drift_applied;

  // FREQUENCY
  // A phase that rises samples ever later, so F takes the opposite sign.
  wire [NEGATED_W-1:0] drift_negated = -{drift_phase_change[CRB_TR_ANGLE_W-1], drift_phase_change};
  wire [SCALED_W-1:0] drift_scaled = {
    {(SCALED_W - NEGATED_W - FREQ_SHIFT) {drift_negated[NEGATED_W-1]}},
    drift_negated,
    {FREQ_SHIFT{1'b0}}
  };
  wire [SCALED_W-1:0] drift_rate = drift_measure_long ? drift_scaled :
      {drift_scaled[SCALED_W-2:0], 1'b0};
  wire drift_high = $signed(drift_rate) > $signed(FREQ_MAX);
  wire drift_low = $signed(drift_rate) < $signed(FREQ_MIN);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] drift_clamped = drift_high ? FREQ_MAX : drift_low ? FREQ_MIN : drift_rate;
  /* verilator lint_on UNUSEDSIGNAL */

  // PHASE LEAD
  wire drift_measure_spare = drift_flight_role_q == ROLE_SPARE;
  wire [LEAD_W-1:0] drift_wide = {
    {(LEAD_W - CRB_TR_ANGLE_W) {drift_phase_change[CRB_TR_ANGLE_W-1]}}, drift_phase_change
  };
  wire [LEAD_W-1:0] drift_span = drift_measure_spare ? (drift_wide << 1) : -(drift_wide << 3);
  wire [LEAD_W-1:0] drift_multiple = (drift_wide << 5) + drift_wide + drift_span;
  wire [LEAD_W-1:0] drift_travel = drift_measure_long ? drift_multiple : (drift_multiple << 1);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] drift_ahead = $unsigned($signed(drift_travel) >>> LEAD_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRB_TR_ANGLE_W-1:0] drift_lead = drift_ahead[CRB_TR_ANGLE_W-1:0];

  // AIM
  // The second move aims at the preamble phase that the second pair would
  // show at phase 0 when the new F starts to act.
  wire [CRB_TR_ANGLE_W-1:0] drift_aim_now = drift_angle - drift_applied + drift_lead;

  // APPLY
  // The last pair is applied in the clock of its angle. A spare pair is kept
  // until the last pair is known to be frozen.
  reg [CRB_FREQ_W-1:0] drift_spare_freq_q;
  reg [CRB_TR_ANGLE_W-1:0] drift_spare_aim_q;
  wire drift_measure_last = drift_measure & (drift_flight_role_q == ROLE_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_spare_freq_q <= {CRB_FREQ_W{1'b0}};
      drift_spare_aim_q <= {CRB_TR_ANGLE_W{1'b0}};
    end else if (drift_measure && drift_measure_spare) begin
      drift_spare_freq_q <= drift_clamped[CRB_FREQ_W-1:0];
      drift_spare_aim_q <= drift_aim_now;
    end
  end

  assign drift_apply = drift_pending & (drift_measure_last | drift_fallback);
  assign drift_freq = drift_fallback ? drift_spare_freq_q : drift_clamped[CRB_FREQ_W-1:0];
  assign drift_aim = drift_fallback ? drift_spare_aim_q : drift_aim_now;

endmodule
