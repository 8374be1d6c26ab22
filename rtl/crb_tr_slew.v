// Registered phase word that follows a target the shorter way at a bounded step.
module crb_tr_slew (
    clk,
    rst_n,
    hold,
    target,
    word
);

  `include "crb_defs.vh"

  parameter LIMIT = CRB_PHASE_SLEW;

  localparam [CRB_PHASE_W-1:0] STEP_MAX = LIMIT;
  localparam [CRB_PHASE_W-1:0] HALF_TURN = 1 << (CRB_PHASE_W - 1);

  input wire clk;
  input wire rst_n;
  input wire hold;
  input wire [CRB_PHASE_W-1:0] target;
  output reg [CRB_PHASE_W-1:0] word;

  // A difference of exactly half a turn moves up.
  wire [CRB_PHASE_W-1:0] slew_ahead = target - word;
  wire [CRB_PHASE_W-1:0] slew_behind = word - target;
  wire slew_up = (slew_ahead <= HALF_TURN);
  wire [CRB_PHASE_W-1:0] slew_up_step = (slew_ahead > STEP_MAX) ? STEP_MAX : slew_ahead;
  wire [CRB_PHASE_W-1:0] slew_down_step = (slew_behind > STEP_MAX) ? STEP_MAX : slew_behind;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= {CRB_PHASE_W{1'b0}};
    end else if (!hold) begin
      word <= slew_up ? word + slew_up_step : word - slew_down_step;
    end
  end

endmodule
