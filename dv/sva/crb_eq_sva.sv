// Bound checker of the equalizer stream timing and its fault merge.
module crb_eq_sva (
    clk,
    rst_n,
    sfe_sb,
    frc_beat_fault,
    eq_sb
);

  `include "crb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic frc_beat_fault;
  input logic [CRB_SB_W-1:0] eq_sb;

  // CLOCKS SINCE RESET
  logic [2:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != CRB_EQ_LATENCY[2:0]) begin
      settled_q <= settled_q + 3'd1;
    end
  end

  wire settled = (settled_q == CRB_EQ_LATENCY[2:0]);
  wire valid = eq_sb[CRB_SB_VALID];
  wire sos = eq_sb[CRB_SB_SOS];
  wire eos = eq_sb[CRB_SB_EOS];
  wire [CRB_SB_W-1:0] entering = sfe_sb | ({{(CRB_SB_W - 1) {1'b0}}, frc_beat_fault} << CRB_SB_FAULT);

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // SIDEBAND DELAY WITH THE BEAT FAULT
  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> eq_sb == $past(
      entering, CRB_EQ_LATENCY
  ));

  // CONTIGUOUS SECTORS
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sos || eos) |-> valid);

  a_valid_run :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eos |=> valid && !sos);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || eos |=> !valid || sos);

  /* verilator lint_on SYNCASYNCNET */

endmodule
