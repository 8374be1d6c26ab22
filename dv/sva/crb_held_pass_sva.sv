// Replay phase of a held replay pass.
module crb_held_pass_sva (
    input logic clk,
    input logic rst_n,
    input logic [13:0] frc_sb,
    input logic frc_rpl_retimed,
    input logic [6:0] tr_itp_phase
);

  `include "crb_defs.vh"

  // HELD PASS
  // The replay accumulator is 0 outside a retimed pass, and a pass starts at
  // least the sector gap after the last one ended, so the interpolator phase
  // is 0 on every beat of a held pass.
  a_held_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_sb[CRB_SB_VALID] && frc_sb[CRB_SB_REPLAY] && !frc_rpl_retimed |-> tr_itp_phase == '0);

endmodule
