// Phase word slew limit at the block's port.
module crb_phase_sva (
    input logic clk,
    input logic rst_n,
    input logic [6:0] phase_word
);

  localparam int SLEW = 16;
  localparam int HALF = 64;

  // RESET RELEASE
  logic [1:0] release_sync;
  logic block_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_sync <= 2'b00;
    end else begin
      release_sync <= {release_sync[0], 1'b1};
    end
  end

  // Flops under an asynchronous reset held from time zero only take their
  // reset value at the first clock edge in simulation, so every check starts
  // after it.
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  assign block_ready = armed && release_sync[1];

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
