// Frequency of a retimed pass without a seed, from the preamble drift between two phase measurements.
module crb_tr_drift (
    clk,
    rst_n,
    drift_start,
    drift_enable,
    drift_first,
    drift_second,
    drift_angle,
    drift_move,
    drift_pending,
    drift_freq,
    drift_lead
);

  `include "crb_defs.vh"

  localparam DRIFT_W = CRB_TR_ANGLE_W + 1;
  localparam MOVE_SHIFT = CRB_TR_ANGLE_W - CRB_PHASE_W;  // steps to 2^-10 UI
  localparam PAIR_SHIFT = 4;  // 16 beats between the pairs

  // A drift of 2^-10 UI over 16 beats is 2^9 in 2^-16 steps per clock.
  localparam FREQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W - PAIR_SHIFT;
  localparam [CRB_FREQ_W-1:0] FREQ_MAX = 67109;
  localparam [CRB_FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;
  localparam LEAD_W = CRB_FREQ_W + 5;
  localparam [LEAD_W-1:0] LEAD_HALF_CLOCKS = 25;
  localparam LEAD_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W + 1;  // and the half clocks

  input wire clk;
  input wire rst_n;
  input wire drift_start;
  input wire drift_enable;
  input wire drift_first;
  input wire drift_second;
  input wire [CRB_TR_ANGLE_W-1:0] drift_angle;
  input wire [CRB_PHASE_W-1:0] drift_move;
  output reg drift_pending;
  output wire [CRB_FREQ_W-1:0] drift_freq;
  output wire [CRB_TR_ANGLE_W-1:0] drift_lead;

  // PASS STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_pending <= 1'b0;
    end else if (drift_start) begin
      drift_pending <= drift_enable;
    end else if (drift_second) begin
      drift_pending <= 1'b0;
    end
  end

  // REFERENCE PHASE
  // The first move is added to the first phase, because it is already in
  // the samples of the second pair.
  reg [CRB_TR_ANGLE_W-1:0] drift_reference_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_reference_q <= {CRB_TR_ANGLE_W{1'b0}};
    end else if (drift_pending && drift_first) begin
      drift_reference_q <= drift_angle + {drift_move, {MOVE_SHIFT{1'b0}}};
    end
  end

  // DRIFT TO FREQUENCY
  // A phase that rises samples ever later, so F takes the opposite sign.
  wire [CRB_TR_ANGLE_W-1:0] drift_phase = drift_angle - drift_reference_q;
  wire [DRIFT_W-1:0] drift_negated = -{drift_phase[CRB_TR_ANGLE_W-1], drift_phase};
  wire [CRB_FREQ_W-1:0] drift_scaled = {
    {(CRB_FREQ_W - DRIFT_W - FREQ_SHIFT) {drift_negated[DRIFT_W-1]}}, drift_negated, {FREQ_SHIFT{1'b0}}
  };
  wire drift_high = $signed(drift_scaled) > $signed(FREQ_MAX);
  wire drift_low = $signed(drift_scaled) < $signed(FREQ_MIN);

  assign drift_freq = drift_high ? FREQ_MAX : drift_low ? FREQ_MIN : drift_scaled;

  // PHASE LEAD
  // The samples of the second pair show the accumulator 12.5 clocks before
  // the new F starts to act, so the second move aims at the phase that F
  // reaches by then, -12.5 F scaled by 2^-13 to 2^-10 UI.
  wire [LEAD_W-1:0] drift_freq_wide = {{(LEAD_W - CRB_FREQ_W) {drift_freq[CRB_FREQ_W-1]}}, drift_freq};
  wire [LEAD_W-1:0] drift_travel = drift_freq_wide * LEAD_HALF_CLOCKS;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] drift_ahead = -$unsigned($signed(drift_travel) >>> LEAD_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  assign drift_lead = drift_ahead[CRB_TR_ANGLE_W-1:0];

endmodule
