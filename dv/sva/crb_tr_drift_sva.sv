// Bound checker of the lead that the retimed frequency estimate adds to its second move.
module crb_tr_drift_sva (
    clk,
    rst_n,
    drift_pending,
    drift_phase_change,
    drift_lead
);

  `include "crb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic drift_pending;
  input logic [CRB_TR_ANGLE_W-1:0] drift_phase_change;
  input logic [CRB_TR_ANGLE_W-1:0] drift_lead;

  // floor(25 d / 32) of the signed drift, which stays inside the angle
  // width for every 10-bit d
  function automatic int lead_of(input logic [CRB_TR_ANGLE_W-1:0] change);
    int travel;
    travel = 25 * int'($signed(change));
    return (travel >= 0) ? travel / 32 : -((-travel + 31) / 32);
  endfunction

  /* verilator lint_off SYNCASYNCNET */

  a_drift_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_pending |-> int'($signed(drift_lead)) == lead_of(drift_phase_change));

  /* verilator lint_on SYNCASYNCNET */

endmodule
