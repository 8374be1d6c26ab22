// Frequency of a retimed pass without a seed, from the preamble drift between two phase measurements.
module crb_tr_drift (
    clk,
    rst_n,
    drift_start,
    drift_stop,
    drift_enable,
    drift_measured,
    drift_pair_end,
    drift_frozen,
    drift_record,
    drift_phase,
    drift_first,
    drift_second,
    drift_angle,
    drift_pending,
    drift_drop,
    drift_freq,
    drift_lead
);

  `include "crb_defs.vh"

  localparam RECORD_W = CRB_PHASE_W + 1;  // two applied phases
  localparam ROW_SHIFT = 2;  // the interpolator reads the table at 1/32 UI

  // A drift of 2^-10 UI over the pair spacing is 2^9 in 2^-16 steps per
  // clock for 16 beats.
  localparam NEGATED_W = CRB_TR_ANGLE_W + 1;
  localparam FREQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W - CRB_TR_DRIFT_SHIFT;
  localparam [CRB_FREQ_W-1:0] FREQ_MAX = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam [CRB_FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;

  // The lead is 12.5 clocks of drift at the unclamped F, 25 d / 32 in
  // 2^-10 UI, formed beside the clamp.
  localparam LEAD_W = CRB_TR_ANGLE_W + 5;
  localparam LEAD_SHIFT = 5;

  input wire clk;
  input wire rst_n;
  input wire drift_start;
  input wire drift_stop;
  input wire drift_enable;
  input wire drift_measured;
  input wire drift_pair_end;
  input wire drift_frozen;
  input wire drift_record;
  input wire [CRB_PHASE_W-1:0] drift_phase;
  input wire drift_first;
  input wire drift_second;
  input wire [CRB_TR_ANGLE_W-1:0] drift_angle;
  output reg drift_pending;
  output wire drift_drop;
  output wire [CRB_FREQ_W-1:0] drift_freq;
  output wire [CRB_TR_ANGLE_W-1:0] drift_lead;

  // FREEZE ON A MEASURED BEAT
  // A freeze on either beat of a pair drops the estimate at the pair's
  // second beat.
  reg drift_frozen_q;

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

  // PASS STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_pending <= 1'b0;
    end else if (drift_start) begin
      drift_pending <= drift_enable & ~drift_stop;
    end else if (drift_stop || drift_drop || drift_second) begin
      drift_pending <= 1'b0;
    end
  end

  // FIRST PAIR AND APPLIED PHASE
  // The first pair is read at phase 0. The phases applied to the beats of
  // the second pair are kept as the table rows read them.
  reg [CRB_TR_ANGLE_W-1:0] drift_reference_q;
  reg [RECORD_W-1:0] drift_applied_q;
  wire [RECORD_W-1:0] drift_row_phase = {
    drift_phase[CRB_PHASE_W-1], drift_phase[CRB_PHASE_W-1:ROW_SHIFT], {ROW_SHIFT{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_reference_q <= {CRB_TR_ANGLE_W{1'b0}};
      drift_applied_q   <= {RECORD_W{1'b0}};
    end else begin
      if (drift_start) begin
        drift_applied_q <= {RECORD_W{1'b0}};
      end else if (drift_pending && drift_record) begin
        drift_applied_q <= drift_applied_q + drift_row_phase;
      end
      if (drift_pending && drift_first) begin
        drift_reference_q <= drift_angle;
      end
    end
  end

  // DRIFT
  // The record holds twice the mean applied phase in steps, which is four
  // times it in 2^-10 UI.
  wire [CRB_TR_ANGLE_W-1:0] drift_applied = {drift_applied_q, 2'b00};
  wire [CRB_TR_ANGLE_W-1:0] drift_phase_change = drift_angle - drift_reference_q - drift_applied;

  // FREQUENCY
  // A phase that rises samples ever later, so F takes the opposite sign.
  wire [NEGATED_W-1:0] drift_negated = -{drift_phase_change[CRB_TR_ANGLE_W-1], drift_phase_change};
  wire [CRB_FREQ_W-1:0] drift_scaled = {
    {(CRB_FREQ_W - NEGATED_W - FREQ_SHIFT) {drift_negated[NEGATED_W-1]}},
    drift_negated,
    {FREQ_SHIFT{1'b0}}
  };
  wire drift_high = $signed(drift_scaled) > $signed(FREQ_MAX);
  wire drift_low = $signed(drift_scaled) < $signed(FREQ_MIN);

  assign drift_freq = drift_high ? FREQ_MAX : drift_low ? FREQ_MIN : drift_scaled;

  // PHASE LEAD
  wire [LEAD_W-1:0] drift_wide = {
    {(LEAD_W - CRB_TR_ANGLE_W) {drift_phase_change[CRB_TR_ANGLE_W-1]}}, drift_phase_change
  };
  wire [LEAD_W-1:0] drift_travel = (drift_wide << 4) + (drift_wide << 3) + drift_wide;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] drift_ahead = $unsigned($signed(drift_travel) >>> LEAD_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  assign drift_lead = drift_ahead[CRB_TR_ANGLE_W-1:0];

endmodule
