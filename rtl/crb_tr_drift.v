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
    drift_aim_valid,
    drift_aim
);

  `include "crb_defs.vh"

  localparam DRIFT_W = CRB_TR_ANGLE_W + 1;
  localparam MOVE_SHIFT = CRB_TR_ANGLE_W - CRB_PHASE_W;  // steps to 2^-10 UI
  localparam PAIR_SHIFT = 4;  // 16 beats between the pairs

  // A drift of 2^-10 UI over 16 beats is 2^9 in 2^-16 steps per clock.
  localparam FREQ_SHIFT = CRB_PHASE_ACC_W - CRB_TR_ANGLE_W - PAIR_SHIFT;
  localparam [CRB_FREQ_W-1:0] FREQ_MAX = 67109;
  localparam [CRB_FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;

  // The lead is the drift of 12.5 clocks at the new F, -floor(25 F / 2^14)
  // in 2^-10 UI. Below the clamp that is ceil(25 d / 32), and at the clamp,
  // which d reaches at 132, it is 103 or -102.
  localparam LEAD_W = CRB_TR_ANGLE_W + 6;
  localparam [CRB_TR_ANGLE_W-1:0] DRIFT_CLAMP = 132;
  localparam [CRB_TR_ANGLE_W-1:0] LEAD_UP = 103;
  localparam [CRB_TR_ANGLE_W-1:0] LEAD_DOWN_SIZE = 102;
  localparam [CRB_TR_ANGLE_W-1:0] LEAD_DOWN = -LEAD_DOWN_SIZE;
  localparam [LEAD_W-1:0] LEAD_ROUND = 31;
  localparam LEAD_SHIFT = 5;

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
  output reg drift_aim_valid;
  output reg [CRB_TR_ANGLE_W-1:0] drift_aim;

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
  // The aim of the second move is registered, so the move enters the
  // accumulator one clock after F. Folding the lead into the move in the
  // clock of the angle would put the drift, its scaling and the rounding in
  // series with the accumulator add.
  wire [LEAD_W-1:0] drift_wide = {{(LEAD_W - CRB_TR_ANGLE_W) {drift_phase[CRB_TR_ANGLE_W-1]}}, drift_phase};
  wire [LEAD_W-1:0] drift_travel = (drift_wide << 4) + (drift_wide << 3) + drift_wide + LEAD_ROUND;
  wire drift_up = $signed(drift_phase) >= $signed(DRIFT_CLAMP);
  wire drift_down = $signed(drift_phase) <= -$signed(DRIFT_CLAMP);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] drift_ahead = $unsigned($signed(drift_travel) >>> LEAD_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRB_TR_ANGLE_W-1:0] drift_lead = drift_up ? LEAD_UP : drift_down ? LEAD_DOWN :
      drift_ahead[CRB_TR_ANGLE_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_aim_valid <= 1'b0;
      drift_aim <= {CRB_TR_ANGLE_W{1'b0}};
    end else begin
      drift_aim_valid <= drift_pending & drift_second & ~drift_start;
      drift_aim <= drift_angle + drift_lead;
    end
  end

endmodule
