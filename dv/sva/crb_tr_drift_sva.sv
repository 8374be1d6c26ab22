// Bound checker of the frequency and lead that the retimed frequency estimate forms.
module crb_tr_drift_sva (
    clk,
    rst_n,
    drift_pending,
    drift_switch_beats,
    drift_long_last_q,
    drift_last_q,
    drift_measure,
    drift_phase_change,
    drift_clamped,
    drift_lead
);

  `include "crb_defs.vh"

  localparam int FREQ_LIMIT = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam int END_W = CRB_BEAT_IDX_W + 1;

  input logic clk;
  input logic rst_n;
  input logic drift_pending;
  input logic [CRB_BEAT_IDX_W-1:0] drift_switch_beats;
  input logic [END_W-1:0] drift_long_last_q;
  input logic [END_W-1:0] drift_last_q;
  input logic drift_measure;
  input logic [CRB_TR_ANGLE_W-1:0] drift_phase_change;
  input logic [CRB_FREQ_W:0] drift_clamped;
  input logic [CRB_TR_ANGLE_W-1:0] drift_lead;

  // -d x 2^9 for a drift over 16 beats, within the retimed limit. An
  // 8-beat estimate sums two 8-beat drifts into one over 16.
  function automatic int freq_of(input logic [CRB_TR_ANGLE_W-1:0] change);
    int rate;
    rate = -int'($signed(change)) * 512;
    return (rate > FREQ_LIMIT) ? FREQ_LIMIT : (rate < -FREQ_LIMIT) ? -FREQ_LIMIT : rate;
  endfunction

  // Drift over the 12.5 clocks from the second pair to the new F,
  // floor(25 d / 32).
  function automatic int lead_of(input logic [CRB_TR_ANGLE_W-1:0] change);
    int travel;
    travel = 25 * int'($signed(change));
    return (travel >= 0) ? travel / 32 : -((-travel + 31) / 32);
  endfunction

  function automatic int angle_of(input int value);
    return ((value % 1024) + 1024) % 1024;
  endfunction

  /* verilator lint_off SYNCASYNCNET */

  // The last pairs are taken from TR_SWITCH at the sector start, which holds
  // only while the active TR_SWITCH stays put through the estimate.
  a_drift_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_pending |-> drift_last_q == END_W'(int'(drift_switch_beats) - 1) &&
      drift_long_last_q == END_W'(int'(drift_switch_beats) - 12));

  a_drift_freq :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_measure |-> int'($signed(drift_clamped)) == freq_of(drift_phase_change));

  a_drift_lead :
  assert property (@(posedge clk) disable iff (!rst_n)
      drift_measure |->
      int'(drift_lead) == angle_of(lead_of(drift_phase_change)));

  /* verilator lint_on SYNCASYNCNET */

endmodule
