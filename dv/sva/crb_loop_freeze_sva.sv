// Bound checker of the loop freezes, each loop update traced to its beat through the stream sideband.
module crb_loop_freeze_sva (
    clk,
    rst_n,
    frc_sb,
    sfe_sb,
    fdts_sb,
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
    regs_tr_ctrl,
    regs_tr_switch,
    tr_slew_done,
    frc_ta_mode,
    gain_update,
    blw_update,
    gain_acc,
    blw_acc,
    lms_update,
    lms_acc,
    tr_err_sample,
    tr_prop,
    tr_int
);

  `include "crb_defs.vh"

  localparam MASK_STRIDE = 8;
  localparam GAIN_ACC_W = CRB_FE_GAIN_W + CRB_FE_LOOP_FRAC;
  localparam BLW_ACC_W = CRB_FE_BLW_W + CRB_FE_LOOP_FRAC;
  localparam LMS_ACC_W = CRB_FIR_TAPS * (CRB_FIR_COEF_W + CRB_EQ_LMS_FRAC);

  // Update clocks of the specification. The front-end loops update at the
  // end of clock t + 14 for a beat entering the front end in clock t, and
  // the LMS loop at u + 11 for a beat entering the equalizer in clock u. A
  // timing error of a beat at the front-end output in clock t is in the
  // phase accumulator two clocks after it is formed, at t + 6 in
  // acquisition and t + 15 in tracking, so it is formed at t + 4 or t + 13,
  // three clocks after the beat leaves the tentative detector in tracking.
  // That puts the error stage 10 clocks after the front-end output. The
  // coasting rule says six clocks for acquisition, which the schedule from
  // S + 7 and the accumulator clock both rule out, so four is used.
  localparam FE_UPDATE = 14;
  localparam LMS_UPDATE = 11;
  localparam ACQ_FORMED = 4;
  localparam TRK_FORMED = 13;
  localparam TRK_AFTER_DETECTOR = 3;
  localparam TRK_START = 21;  // clocks after S
  localparam ACQ_START = 7;
  localparam ERR_STAGE = TRK_FORMED - TRK_AFTER_DETECTOR;
  localparam FE_LAG = FE_UPDATE - CRB_SFE_LATENCY - ERR_STAGE;
  localparam LMS_LAG = LMS_UPDATE - ERR_STAGE;
  localparam ENTRY_DEPTH = CRB_SFE_LATENCY + ERR_STAGE;
  localparam SLOTS = 4;  // sectors whose beats are kept
  localparam SLOT_BEATS = 1 << CRB_BEAT_IDX_W;

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic [CRB_SB_W-1:0] fdts_sb;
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
  input logic [CRB_TR_CTRL_W-1:0] regs_tr_ctrl;
  input logic [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  input logic tr_slew_done;
  input logic frc_ta_mode;
  input logic gain_update;
  input logic blw_update;
  input logic [GAIN_ACC_W-1:0] gain_acc;
  input logic [BLW_ACC_W-1:0] blw_acc;
  input logic lms_update;
  input logic [LMS_ACC_W-1:0] lms_acc;
  input logic tr_err_sample;
  input logic [CRB_PHASE_ACC_W-1:0] tr_prop;
  input logic [CRB_TR_ERR_W-1:0] tr_int;

  typedef struct packed {
    logic valid;
    logic replay;
    int sector;
    int index;
  } beat_t;

  typedef struct packed {
    int sector;
    int index;
    logic [CRB_FREEZE_W-1:0] frozen;
  } entry_t;

  // BEAT NUMBERING AT EACH STAGE
  // Sectors are counted from reset and beats from each start of sector,
  // on the sideband of the front-end input, the front-end output and the
  // tentative detector output. Every unit keeps its sectors in order, so
  // the three counts name the same beat, which the sideband checks below
  // hold the pipeline to.
  localparam STAGES = 3;
  localparam ENTRY = 0;
  localparam OUTPUT = 1;
  localparam ERROR = 2;

  logic [CRB_SB_W-1:0] stage_sb[STAGES];
  int stage_sector_q[STAGES];
  int stage_next_q[STAGES];
  beat_t stage_beat[STAGES];
  logic stage_sos[STAGES];

  assign stage_sb[ENTRY] = frc_sb;
  assign stage_sb[OUTPUT] = sfe_sb;
  assign stage_sb[ERROR] = fdts_sb;

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      stage_sos[stage] = stage_sb[stage][CRB_SB_VALID] && stage_sb[stage][CRB_SB_SOS];
      stage_beat[stage].valid = stage_sb[stage][CRB_SB_VALID];
      stage_beat[stage].replay = stage_sb[stage][CRB_SB_REPLAY];
      stage_beat[stage].sector = stage_sos[stage] ? stage_sector_q[stage] + 1 : stage_sector_q[stage];
      stage_beat[stage].index = stage_sos[stage] ? 0 : stage_next_q[stage];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_sector_q[stage] <= 0;
        stage_next_q[stage]   <= 0;
      end
    end else begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (stage_beat[stage].valid) begin
          stage_sector_q[stage] <= stage_beat[stage].sector;
          stage_next_q[stage]   <= stage_beat[stage].index + 1;
        end
      end
    end
  end

  // The sideband of each beat at the front-end input, followed by the
  // stage delays, must be the sideband of the later stage, apart from the
  // fault flag that joins it at the equalizer input.
  localparam [CRB_SB_W-1:0] FOLLOWED = ~(CRB_SB_W'(1) << CRB_SB_FAULT);
  logic [CRB_SB_W-1:0] entry_line_q[ENTRY_DEPTH];

  function automatic logic [CRB_SB_W-1:0] followed(input logic [CRB_SB_W-1:0] sb);
    return sb[CRB_SB_VALID] ? sb & FOLLOWED : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ENTRY_DEPTH; stage++) entry_line_q[stage] <= '0;
    end else begin
      entry_line_q[0] <= followed(frc_sb);
      for (int stage = 1; stage < ENTRY_DEPTH; stage++) entry_line_q[stage] <= entry_line_q[stage-1];
    end
  end

  beat_t at_output;
  beat_t at_error;

  always_comb begin
    at_output = stage_beat[OUTPUT].valid ? stage_beat[OUTPUT] : '0;
    at_error = stage_beat[ERROR].valid ? stage_beat[ERROR] : '0;
  end

  // REFERENCE FREEZE AT THE FRONT-END OUTPUT
  // From the flags of each beat, its fault masks and the holdoff, as the
  // fault response specifies them, and kept by sector and beat number.
  wire out_valid = stage_beat[OUTPUT].valid;
  wire out_sos = stage_sos[OUTPUT];
  wire flagged = out_valid && ((|flt_active) || flt_span);
  logic [CRB_FREEZE_W-1:0] flag_mask;
  logic [CRB_FREEZE_W-1:0] held_q;
  int quiet_q;
  logic [CRB_FREEZE_W-1:0] held;
  int quiet;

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
  end

  entry_t freeze_map[SLOTS][SLOT_BEATS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= '0;
      quiet_q <= 0;
    end else if (out_valid) begin
      held_q  <= held;
      quiet_q <= quiet;
    end
  end

  // The map is testbench state with no reset value to restore, since every
  // look-up matches the sector and the beat number it wrote.
  always_ff @(posedge clk) begin
    if (rst_n && out_valid) begin
      freeze_map[stage_beat[OUTPUT].sector%SLOTS][stage_beat[OUTPUT].index%SLOT_BEATS] <=
          '{sector: stage_beat[OUTPUT].sector, index: stage_beat[OUTPUT].index, frozen: held};
    end
  end

  function automatic logic [CRB_FREEZE_W-1:0] frozen_on(input int sector, input int index, output logic known);
    entry_t entry;
    known = 1'b0;
    if (index < 0) return '0;
    entry = freeze_map[sector%SLOTS][index%SLOT_BEATS];
    known = (entry.sector == sector) && (entry.index == index);
    return known ? entry.frozen : '0;
  endfunction

  // Freeze of a loop on a beat, on the beat before it and on the beat after
  // it, from the map.
  typedef struct packed {
    logic on;
    logic before_fault;
    logic after_holdoff;
  } edge_t;

  localparam LOOP_W = $clog2(CRB_FREEZE_W);

  function automatic edge_t freeze_edges(input logic valid, input int sector, input int index,
                                         input logic [LOOP_W-1:0] loop);
    edge_t result;
    logic [CRB_FREEZE_W-1:0] here;
    logic [CRB_FREEZE_W-1:0] next;
    logic [CRB_FREEZE_W-1:0] prev;
    logic known_here;
    logic known_next;
    logic known_prev;
    result = '0;
    if (!valid) return result;
    here = frozen_on(sector, index, known_here);
    next = frozen_on(sector, index + 1, known_next);
    prev = frozen_on(sector, index - 1, known_prev);
    result.on = known_here && here[loop];
    result.before_fault = known_here && !here[loop] && known_next && next[loop];
    result.after_holdoff = known_here && !here[loop] && known_prev && prev[loop];
    return result;
  endfunction

  // BEATS AT THE LOOP STAGES
  // err_line_q[d - 1] holds the beat that was on the tentative detector's
  // output d clocks ago, and acq_line_q[d - 1] the beat that was at the
  // front-end output d clocks ago.
  localparam ERR_DEPTH = TRK_AFTER_DETECTOR;
  beat_t err_line_q[ERR_DEPTH];
  beat_t acq_line_q[ACQ_FORMED];
  longint cycle_q;
  longint slew_clock_q;
  int slew_sector_q;
  logic slew_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ERR_DEPTH; stage++) err_line_q[stage] <= '0;
      for (int stage = 0; stage < ACQ_FORMED; stage++) acq_line_q[stage] <= '0;
      cycle_q <= 0;
      slew_clock_q <= 0;
      slew_sector_q <= 0;
      slew_seen_q <= 1'b0;
    end else begin
      err_line_q[0] <= at_error;
      for (int stage = 1; stage < ERR_DEPTH; stage++) err_line_q[stage] <= err_line_q[stage-1];
      acq_line_q[0] <= at_output;
      for (int stage = 1; stage < ACQ_FORMED; stage++) acq_line_q[stage] <= acq_line_q[stage-1];
      cycle_q <= cycle_q + 1;
      if (tr_slew_done) begin
        slew_clock_q  <= cycle_q;
        slew_sector_q <= stage_sector_q[OUTPUT];
        slew_seen_q   <= 1'b1;
      end
    end
  end

  beat_t fe_beat;
  beat_t lms_beat;
  beat_t acq_beat;
  beat_t trk_beat;
  edge_t gain_edge;
  edge_t blw_edge;
  edge_t lms_edge;
  edge_t acq_edge;
  edge_t trk_edge;

  always_comb begin
    fe_beat  = err_line_q[FE_LAG-1];
    lms_beat = err_line_q[LMS_LAG-1];
    acq_beat = acq_line_q[ACQ_FORMED-1];
    trk_beat = err_line_q[TRK_AFTER_DETECTOR-1];
    if (acq_beat.index * CRB_LANES >= int'(regs_tr_switch)) acq_beat.valid = 1'b0;
    if (trk_beat.index * CRB_LANES < int'(regs_tr_switch)) trk_beat.valid = 1'b0;
    gain_edge = freeze_edges(fe_beat.valid, fe_beat.sector, fe_beat.index, LOOP_W'(CRB_FREEZE_GAIN));
    blw_edge = freeze_edges(fe_beat.valid, fe_beat.sector, fe_beat.index, LOOP_W'(CRB_FREEZE_BASELINE));
    lms_edge = freeze_edges(lms_beat.valid, lms_beat.sector, lms_beat.index, LOOP_W'(CRB_FREEZE_LMS));
    acq_edge = freeze_edges(acq_beat.valid, acq_beat.sector, acq_beat.index, LOOP_W'(CRB_FREEZE_TIMING));
    trk_edge = freeze_edges(trk_beat.valid, trk_beat.sector, trk_beat.index, LOOP_W'(CRB_FREEZE_TIMING));
  end

  // FRONT-END LOOPS
  // The error beat must belong to the sector that entered the front end
  // last, a start entering now included, and reach ADAPT_START. The
  // baseline loop ignores errors and its freeze in thermal-asperity mode.
  // A strobe in the clock a sector starts is not judged, because the
  // restart of that clock overrides the update.
  wire fe_own = fe_beat.valid && (fe_beat.sector == stage_beat[ENTRY].sector) && !stage_sos[ENTRY] &&
      (fe_beat.index * CRB_LANES >= int'(regs_adapt_start));
  wire gain_offered = fe_own && (fe_beat.replay ? regs_alt_fe_agc[CRB_FE_LOOP_EN] :
                                                  regs_fe_agc[CRB_FE_LOOP_EN]);
  wire blw_offered = fe_own && !frc_ta_mode && (fe_beat.replay ? regs_alt_fe_blw[CRB_FE_LOOP_EN] :
                                                                 regs_fe_blw[CRB_FE_LOOP_EN]);

  // LMS LOOP
  // The same rules, counted at the equalizer input.
  wire lms_offered = lms_beat.valid && (lms_beat.sector == stage_beat[OUTPUT].sector) && !out_sos &&
      (lms_beat.index * CRB_LANES >= int'(regs_adapt_start)) &&
      (lms_beat.replay ? regs_alt_eq_lms[CRB_EQ_LMS_EN] : regs_eq_lms[CRB_EQ_LMS_EN]);

  // TIMING LOOP
  // The schedule of a live sector from S, the clock of tr_slew_done. An
  // error is used while its sector is the one at the front-end output.
  // Replay passes are checked for the freeze only.
  wire loop_en = regs_tr_ctrl[CRB_TR_CTRL_LOOP_EN];
  wire slew_known = slew_seen_q && (slew_sector_q == stage_beat[OUTPUT].sector) && !out_sos;
  wire acq_own = acq_beat.valid && (acq_beat.sector == stage_beat[OUTPUT].sector) && !out_sos;
  wire trk_own = trk_beat.valid && (trk_beat.sector == stage_beat[OUTPUT].sector) && !out_sos;
  wire acq_live = acq_own && !acq_beat.replay;
  wire trk_live = trk_own && !trk_beat.replay;
  wire acq_offered = acq_live && loop_en && slew_known &&
      (cycle_q - ACQ_FORMED >= slew_clock_q + ACQ_START);
  wire trk_offered = trk_live && loop_en && slew_known && (cycle_q >= slew_clock_q + TRK_START);
  wire tr_offered = acq_offered || trk_offered;
  wire tr_frozen = acq_edge.on || trk_edge.on;
  wire tr_before_fault = acq_offered ? acq_edge.before_fault : trk_edge.before_fault;
  wire tr_after_holdoff = acq_offered ? acq_edge.after_holdoff : trk_edge.after_holdoff;

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // BEATS FOLLOWED DOWN THE PIPELINE
  a_output_beat :
  assert property (@(posedge clk) disable iff (!rst_n) followed(sfe_sb) == entry_line_q[CRB_SFE_LATENCY-1]);

  a_error_beat :
  assert property (@(posedge clk) disable iff (!rst_n) followed(fdts_sb) == entry_line_q[ENTRY_DEPTH-1]);

  // GAIN LOOP
  a_gain_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) gain_edge.on |-> !gain_update);

  a_gain_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) gain_edge.on && !stage_sos[ENTRY] |=> $stable(
      gain_acc
  ));

  a_gain_before_fault :
  assert property (@(posedge clk) disable iff (!rst_n) gain_offered && gain_edge.before_fault |-> gain_update);

  a_gain_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) gain_offered && gain_edge.after_holdoff |-> gain_update);

  a_gain_released :
  assert property (@(posedge clk) disable iff (!rst_n) gain_offered && !gain_edge.on |-> gain_update);

  a_gain_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) gain_update && !stage_sos[ENTRY] |-> gain_offered);

  c_gain_before_fault :
  cover property (@(posedge clk) disable iff (!rst_n) gain_offered && gain_edge.before_fault && gain_update);

  c_gain_after_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n) gain_offered && gain_edge.after_holdoff && gain_update);

  // BASELINE LOOP
  a_blw_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) blw_edge.on && !frc_ta_mode |-> !blw_update);

  a_blw_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) blw_edge.on && !stage_sos[ENTRY] && !frc_ta_mode |=>
                   $stable(blw_acc));

  a_blw_before_fault :
  assert property (@(posedge clk) disable iff (!rst_n) blw_offered && blw_edge.before_fault |-> blw_update);

  a_blw_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) blw_offered && blw_edge.after_holdoff |-> blw_update);

  a_blw_released :
  assert property (@(posedge clk) disable iff (!rst_n) blw_offered && !blw_edge.on |-> blw_update);

  a_blw_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) blw_update && !stage_sos[ENTRY] && !frc_ta_mode |->
                   blw_offered);

  c_blw_before_fault :
  cover property (@(posedge clk) disable iff (!rst_n) blw_offered && blw_edge.before_fault && blw_update);

  c_blw_after_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n) blw_offered && blw_edge.after_holdoff && blw_update);

  // LMS LOOP
  a_lms_frozen_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lms_edge.on |-> !lms_update);

  a_lms_frozen_holds :
  assert property (@(posedge clk) disable iff (!rst_n) lms_edge.on && !out_sos |=> $stable(lms_acc));

  a_lms_before_fault :
  assert property (@(posedge clk) disable iff (!rst_n) lms_offered && lms_edge.before_fault |-> lms_update);

  a_lms_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) lms_offered && lms_edge.after_holdoff |-> lms_update);

  a_lms_released :
  assert property (@(posedge clk) disable iff (!rst_n) lms_offered && !lms_edge.on |-> lms_update);

  a_lms_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) lms_update |-> lms_offered);

  c_lms_before_fault :
  cover property (@(posedge clk) disable iff (!rst_n) lms_offered && lms_edge.before_fault && lms_update);

  c_lms_after_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n) lms_offered && lms_edge.after_holdoff && lms_update);

  // TIMING LOOP
  a_timing_frozen_error :
  assert property (@(posedge clk) disable iff (!rst_n) tr_frozen |-> !tr_err_sample);

  a_timing_coasts :
  assert property (@(posedge clk) disable iff (!rst_n) tr_frozen |=> tr_prop == '0 && tr_int == '0);

  a_timing_before_fault :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_before_fault |-> tr_err_sample);

  a_timing_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_after_holdoff |-> tr_err_sample);

  a_timing_released :
  assert property (@(posedge clk) disable iff (!rst_n) tr_offered && !tr_frozen |-> tr_err_sample);

  a_timing_offered_only :
  assert property (@(posedge clk) disable iff (!rst_n) tr_err_sample && (acq_live || trk_live) |-> tr_offered);

  c_timing_before_fault :
  cover property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_before_fault && tr_err_sample);

  c_timing_after_holdoff :
  cover property (@(posedge clk) disable iff (!rst_n) tr_offered && tr_after_holdoff && tr_err_sample);

  /* verilator lint_on SYNCASYNCNET */

endmodule
