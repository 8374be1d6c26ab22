// Bound checker of the phase word slew limit and its hold during replay.
module crb_tr_sva (
    clk,
    rst_n,
    frc_sb,
    phase_word
);

  `include "crb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_PHASE_W-1:0] phase_word;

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
  function automatic logic [CRB_PHASE_W-1:0] distance(input logic [CRB_PHASE_W-1:0] from_word,
                                                      input logic [CRB_PHASE_W-1:0] to_word);
    logic [CRB_PHASE_W-1:0] up;
    logic [CRB_PHASE_W-1:0] down;
    up   = to_word - from_word;
    down = from_word - to_word;
    return (up < down) ? up : down;
  endfunction

  wire replay_beat = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_REPLAY];

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // SLEW LIMIT
  a_slew :
  assert property (@(posedge clk) disable iff (!rst_n) settled_q |-> distance(
      $past(phase_word), phase_word
  ) <= CRB_PHASE_SLEW[CRB_PHASE_W-1:0]);

  // HOLD DURING REPLAY
  a_replay_hold :
  assert property (@(posedge clk) disable iff (!rst_n) replay_beat |=> $stable(phase_word));

  /* verilator lint_on SYNCASYNCNET */

endmodule
