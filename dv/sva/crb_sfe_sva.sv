// Bound checker of the front-end stream timing and the zero fill between sectors.
module crb_sfe_sva (
    clk,
    rst_n,
    frc_sb,
    sfe_data,
    sfe_sb
);

  `include "crb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_FE_BUS_W-1:0] sfe_data;
  input logic [CRB_SB_W-1:0] sfe_sb;

  // CLOCKS SINCE RESET
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != CRB_SFE_LATENCY[1:0]) begin
      settled_q <= settled_q + 2'd1;
    end
  end

  wire settled = (settled_q == CRB_SFE_LATENCY[1:0]);
  wire valid = sfe_sb[CRB_SB_VALID];
  wire sos = sfe_sb[CRB_SB_SOS];
  wire eos = sfe_sb[CRB_SB_EOS];

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // SIDEBAND DELAY
  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> sfe_sb == $past(
      frc_sb, CRB_SFE_LATENCY
  ));

  // CONTIGUOUS SECTORS
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sos || eos) |-> valid);

  a_valid_run :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eos |=> valid && !sos);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || eos |=> !valid || sos);

  // ZERO BETWEEN SECTORS
  a_zero_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !valid |-> sfe_data == '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
