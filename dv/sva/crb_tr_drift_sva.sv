// Bound checker of the free pairs, the frequency and the lead of the retimed frequency estimate.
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
    drift_lead,
    sfe_sb,
    sfe_envelope,
    flt_active,
    flt_span,
    regs_flt_mask,
    regs_flt_holdoff,
    drop_threshold,
    regs_span_freeze,
    frc_freeze,
    frc_estimate_freeze,
    pair_measured,
    pair_free
);

  `include "crb_defs.vh"

  localparam int FREQ_LIMIT = CRB_TR_FREQ_LIMIT_RETIMED;
  localparam int END_W = CRB_BEAT_IDX_W + 1;
  localparam int MASK_STRIDE = 8;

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
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic [CRB_FE_ENV_W-1:0] sfe_envelope;
  input logic [CRB_FAULT_KINDS_W-1:0] flt_active;  // detectors on the beat at the front-end output
  input logic flt_span;  // and its recorded span
  input logic [CRB_FLT_REG_W-1:0] regs_flt_mask;
  input logic [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  input logic [CRB_FE_ENV_W-1:0] drop_threshold;
  input logic [CRB_FREEZE_W-1:0] regs_span_freeze;
  input logic [CRB_FREEZE_W-1:0] frc_freeze;
  input logic frc_estimate_freeze;
  input logic pair_measured;  // a pair's vector enters the CORDIC
  input logic pair_free;  // and its free flag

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

  wire valid = sfe_sb[CRB_SB_VALID];
  wire sos = valid & sfe_sb[CRB_SB_SOS];

  // FREEZE OF THE ESTIMATE
  // Kept from the masks and the detectors alone, with no recorded span: the
  // timing bit of every fault since the last fault-free beat holds for the
  // holdoff of fault-free beats after the last of them. A span beat with no
  // fault of its own counts as fault-free here, unless the span freezes
  // timing and the beat's envelope is below the dropout threshold.
  logic hold_q;
  int quiet_q;
  logic hold;
  int quiet;
  logic frozen_q;
  logic frozen_before_q;  // the beat before, which is the pair's first beat

  always_comb begin
    hold  = sos ? 1'b0 : hold_q;
    quiet = sos ? 0 : quiet_q;
    if (flt_active != '0) begin
      for (int kind = 0; kind < CRB_FAULT_KINDS_W; kind++) begin
        if (flt_active[kind] && regs_flt_mask[kind*MASK_STRIDE+CRB_FREEZE_TIMING]) hold = 1'b1;
      end
      quiet = int'(regs_flt_holdoff);
    end else if (quiet > 0) begin
      quiet = quiet - 1;
    end else begin
      hold = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
      quiet_q <= 0;
      frozen_q <= 1'b0;
      frozen_before_q <= 1'b0;
    end else begin
      if (valid) begin
        hold_q  <= hold;
        quiet_q <= quiet;
      end
      frozen_q <= valid && (hold || (flt_span && regs_span_freeze[CRB_FREEZE_TIMING] &&
          sfe_envelope < drop_threshold));
      frozen_before_q <= frozen_q;
    end
  end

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

  a_estimate_freeze :
  assert property (@(posedge clk) disable iff (!rst_n) frc_estimate_freeze == frozen_q);

  a_estimate_within_freeze :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_estimate_freeze |-> frc_freeze[CRB_FREEZE_TIMING]);

  // A pair is free when neither of its two adjacent beats is frozen for the
  // estimate. Its vector enters the CORDIC in the clock the freeze of its
  // second beat arrives.
  a_pair_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_measured |-> pair_free == !(frozen_q || frozen_before_q));

  // A pair that a recorded span alone freezes
  c_pair_span_only :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_measured && pair_free && frc_freeze[CRB_FREEZE_TIMING]);

  /* verilator lint_on SYNCASYNCNET */

endmodule
