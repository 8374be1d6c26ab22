// Bound checker of the loop freezes, each counted at its own loop's stage from the flags of the beats.
module crb_loop_freeze_sva (
    clk,
    rst_n,
    frc_sb,
    sfe_sb,
    flt_active,
    flt_span,
    regs_flt_mask,
    regs_flt_holdoff,
    regs_span_freeze,
    regs_fe_agc,
    regs_alt_fe_agc,
    regs_fe_blw,
    regs_alt_fe_blw,
    regs_eq_lms,
    regs_alt_eq_lms,
    regs_adapt_start,
    frc_ta_mode,
    gain_update,
    blw_update,
    gain_acc,
    blw_acc,
    lms_update,
    lms_acc,
    tr_loop_en,
    tr_acq_use,
    tr_trk_use,
    tr_err_sample,
    tr_prop,
    tr_int
);

  `include "crb_defs.vh"

  localparam MASK_STRIDE = 8;
  localparam GAIN_ACC_W = CRB_FE_GAIN_W + CRB_FE_LOOP_FRAC;
  localparam BLW_ACC_W = CRB_FE_BLW_W + CRB_FE_LOOP_FRAC;
  localparam LMS_ACC_W = CRB_FIR_TAPS * (CRB_FIR_COEF_W + CRB_EQ_LMS_FRAC);

  // Clocks from a beat at the front-end output to the use of its error, as
  // the specification states them: the front-end loops update at the end
  // of clock t + 14 for a beat entering in clock t, the LMS loop at u + 11
  // for a beat entering the equalizer in clock u, and a timing error is in
  // the phase two clocks after it is formed, at t + 8 in acquisition and
  // t + 15 in tracking for a beat at the front-end output in clock t.
  localparam FE_LOOP_LAG = 14 - CRB_SFE_LATENCY;
  localparam LMS_LAG = 11;
  localparam ACQ_LAG = 8 - 2;
  localparam TRK_LAG = 15 - 2;
  localparam DEPTH = TRK_LAG;

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic [CRB_FAULT_KINDS_W-1:0] flt_active;
  input logic flt_span;
  input logic [CRB_FLT_REG_W-1:0] regs_flt_mask;
  input logic [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  input logic [CRB_FREEZE_W-1:0] regs_span_freeze;
  input logic [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  input logic [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  input logic [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  input logic [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  input logic [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  input logic [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  input logic [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  input logic frc_ta_mode;
  input logic gain_update;
  input logic blw_update;
  input logic [GAIN_ACC_W-1:0] gain_acc;
  input logic [BLW_ACC_W-1:0] blw_acc;
  input logic lms_update;
  input logic [LMS_ACC_W-1:0] lms_acc;
  input logic tr_loop_en;
  input logic tr_acq_use;
  input logic tr_trk_use;
  input logic tr_err_sample;
  input logic [CRB_PHASE_ACC_W-1:0] tr_prop;
  input logic [CRB_TR_ERR_W-1:0] tr_int;

  typedef struct packed {
    logic valid;
    logic replay;
    int sector;
    int index;
    logic [CRB_FREEZE_W-1:0] frozen;
  } beat_t;

  // BEATS AT THE FRONT-END INPUT
  // Each beat is numbered in its sector as it enters and followed to the
  // front-end output by the front-end latency.
  wire in_valid = frc_sb[CRB_SB_VALID];
  wire in_sos = in_valid && frc_sb[CRB_SB_SOS];
  int in_sector_q;
  int in_next_q;
  beat_t in_line_q[CRB_SFE_LATENCY];
  beat_t entering;

  always_comb begin
    entering = '0;
    entering.valid = in_valid;
    entering.replay = frc_sb[CRB_SB_REPLAY];
    entering.sector = in_sos ? in_sector_q + 1 : in_sector_q;
    entering.index = in_sos ? 0 : in_next_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q <= 0;
      in_next_q   <= 0;
      for (int stage = 0; stage < CRB_SFE_LATENCY; stage++) in_line_q[stage] <= '0;
    end else begin
      if (in_valid) begin
        in_sector_q <= entering.sector;
        in_next_q   <= entering.index + 1;
      end
      in_line_q[0] <= entering;
      for (int stage = 1; stage < CRB_SFE_LATENCY; stage++) in_line_q[stage] <= in_line_q[stage-1];
    end
  end

  // REFERENCE FREEZE AT THE FRONT-END OUTPUT
  // From the flags of each beat, its fault masks and the holdoff, as the
  // fault response specifies them.
  wire out_valid = sfe_sb[CRB_SB_VALID];
  wire out_sos = out_valid && sfe_sb[CRB_SB_SOS];
  wire flagged = out_valid && ((|flt_active) || flt_span);
  logic [CRB_FREEZE_W-1:0] flag_mask;
  logic [CRB_FREEZE_W-1:0] held_q;
  int quiet_q;
  logic [CRB_FREEZE_W-1:0] held;
  int quiet;
  beat_t leaving;

  always_comb begin
    flag_mask = flt_span ? regs_span_freeze : '0;
    for (int kind = 0; kind < CRB_FAULT_KINDS_W; kind++) begin
      if (flt_active[kind]) flag_mask |= regs_flt_mask[kind*MASK_STRIDE+:CRB_FREEZE_W];
    end
    held  = out_sos ? '0 : held_q;
    quiet = out_sos ? 0 : quiet_q;
    if (flagged) begin
      held  = held | flag_mask;
      quiet = int'(regs_flt_holdoff);
    end else if (quiet > 0) begin
      quiet = quiet - 1;
    end else begin
      held = '0;
    end
    leaving = in_line_q[CRB_SFE_LATENCY-1];
    leaving.frozen = out_valid ? held : '0;
  end

  // LOOP STAGES
  // beats_q[d - 1] is the beat that was at the front-end output d clocks ago.
  int out_sector_q;
  beat_t beats_q[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      quiet_q <= 0;
      out_sector_q <= 0;
      for (int stage = 0; stage < DEPTH; stage++) beats_q[stage] <= '0;
    end else begin
      if (out_valid) begin
        held_q  <= held;
        quiet_q <= quiet;
      end
      if (out_sos) out_sector_q <= out_sector_q + 1;
      beats_q[0] <= leaving;
      for (int stage = 1; stage < DEPTH; stage++) beats_q[stage] <= beats_q[stage-1];
    end
  end

  // Front-end loops: the sector is the one that entered the front end last.
  // A restart in the update clock itself wins over the update in the state.
  beat_t fe_beat;
  beat_t lms_beat;
  logic  acq_frozen;
  logic  trk_frozen;
  logic  fe_started;
  logic  lms_started;

  always_comb begin
    fe_beat = beats_q[FE_LOOP_LAG-1];
    lms_beat = beats_q[LMS_LAG-1];
    acq_frozen = beats_q[ACQ_LAG-1].frozen[CRB_FREEZE_TIMING];
    trk_frozen = beats_q[TRK_LAG-1].frozen[CRB_FREEZE_TIMING];
    fe_started = fe_beat.index * CRB_LANES >= int'(regs_adapt_start);
    lms_started = lms_beat.index * CRB_LANES >= int'(regs_adapt_start);
  end

  wire fe_own = fe_beat.valid && (fe_beat.sector == in_sector_q) && fe_started;
  wire gain_offered = fe_own && (fe_beat.replay ? regs_alt_fe_agc[CRB_FE_LOOP_EN] :
                                                  regs_fe_agc[CRB_FE_LOOP_EN]);
  wire blw_offered = fe_own && (fe_beat.replay ? regs_alt_fe_blw[CRB_FE_LOOP_EN] :
                                                 regs_fe_blw[CRB_FE_LOOP_EN]);
  wire gain_frozen = fe_beat.frozen[CRB_FREEZE_GAIN];
  wire blw_frozen = fe_beat.frozen[CRB_FREEZE_BASELINE];

  // LMS loop: the sector is the one that entered the equalizer last.
  wire lms_offered = lms_beat.valid && (lms_beat.sector == out_sector_q) && !out_sos &&
      lms_started && (lms_beat.replay ? regs_alt_eq_lms[CRB_EQ_LMS_EN] : regs_eq_lms[CRB_EQ_LMS_EN]);
  wire lms_frozen = lms_beat.frozen[CRB_FREEZE_LMS];

  // Timing loop: a tracking error in the clock takes precedence.
  wire tr_offered = tr_loop_en && (tr_acq_use || tr_trk_use);
  wire tr_frozen = tr_trk_use ? trk_frozen : acq_frozen;

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // BEAT FOLLOWED TO THE FRONT-END OUTPUT
  a_beat_followed :
  assert property (@(posedge clk) disable iff (!rst_n) leaving.valid == out_valid &&
                   (out_sos -> leaving.index == 0));

  // GAIN LOOP
  a_gain_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) gain_frozen |-> !gain_update);

  a_gain_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) gain_frozen && !in_sos |=> $stable(
      gain_acc
  ));

  a_gain_released :
  assert property (@(posedge clk) disable iff (!rst_n) gain_offered && !gain_frozen |-> gain_update);

  a_gain_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) gain_update |-> gain_offered);

  // BASELINE LOOP
  a_blw_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) blw_frozen |-> !blw_update);

  a_blw_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) blw_frozen && !in_sos && !frc_ta_mode |=> $stable(
      blw_acc
  ));

  a_blw_released :
  assert property (@(posedge clk) disable iff (!rst_n) blw_offered && !blw_frozen |-> blw_update);

  a_blw_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) blw_update |-> blw_offered);

  // LMS LOOP
  a_lms_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lms_frozen |-> !lms_update);

  a_lms_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lms_frozen && !out_sos |=> $stable(lms_acc));

  a_lms_released :
  assert property (@(posedge clk) disable iff (!rst_n) lms_offered && !lms_frozen |-> lms_update);

  a_lms_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) lms_update |-> lms_offered);

  // TIMING LOOP
  a_timing_frozen_error :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_frozen |-> !tr_err_sample);

  a_timing_coasts :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_frozen |=> tr_prop == '0 &&
                   tr_int == '0);

  a_timing_released :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && !tr_frozen |-> tr_err_sample);

  /* verilator lint_on SYNCASYNCNET */

endmodule
