// Phase word slew limit at the block's port.
module crb_phase_sva (
    input logic clk,
    input logic rst_n,
    input logic [6:0] phase_word
);

  localparam int SLEW = 16;
  localparam int HALF = 64;

  // RESET RELEASE
  logic armed;
  logic block_ready;

  crb_ready_sva u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .armed(armed),
      .block_ready(block_ready)
  );

  // SHORTER-WAY STEP
  logic [6:0] past_word;
  logic past_valid;
  logic [6:0] diff;
  int step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_word  <= '0;
      past_valid <= 1'b0;
    end else begin
      past_word  <= phase_word;
      past_valid <= 1'b1;
    end
  end

  // A difference of exactly half a turn counts as a move up.
  assign diff = phase_word - past_word;
  assign step = (int'(diff) > HALF) ? int'(diff) - 2 * HALF : int'(diff);

  a_step_limit :
  assert property (@(posedge clk) disable iff (!block_ready) past_valid |-> step <= SLEW && step >= -SLEW);

  a_zero_in_reset :
  assert property (@(posedge clk) armed && !block_ready |-> phase_word == '0);

  c_full_step_up :
  cover property (@(posedge clk) disable iff (!block_ready) past_valid && step == SLEW);

  c_full_step_down :
  cover property (@(posedge clk) disable iff (!block_ready) past_valid && step == -SLEW);

  // A half-UI zero-phase-start move takes four full steps in a row.
  c_half_turn_slew_up :
  cover property (@(posedge clk) disable iff (!block_ready)
      past_valid && step == SLEW ##1 step == SLEW ##1 step == SLEW ##1 step == SLEW);

  c_half_turn_slew_down :
  cover property (@(posedge clk) disable iff (!block_ready)
      past_valid && step == -SLEW ##1 step == -SLEW ##1 step == -SLEW ##1 step == -SLEW);

endmodule
