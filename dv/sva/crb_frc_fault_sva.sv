// Bound checker of the fault response, the defect spans and the sector status queue.
module crb_frc_fault_sva (
    clk,
    rst_n,
    regs_flt_mask,
    regs_flt_holdoff,
    regs_flt_span_merge,
    regs_span_freeze,
    regs_settings,
    frc_cfg_settings,
    frc_sb,
    sfe_sb,
    sfe_fullscale,
    frc_flt_sb_s1,
    frc_flt_sb_s2,
    frc_flt_full_s1,
    sync_done,
    tr_lol,
    tr_lock,
    frc_flt_active,
    frc_flt_span,
    frc_ta_q,
    frc_lol_close,
    frc_beat_fault,
    frc_lol_erase,
    frc_freeze,
    frc_ta_mode,
    frc_rec_done,
    frc_rec_first,
    frc_rec_last,
    frc_rec_valid,
    frc_rec_count
);

  `include "crb_defs.vh"

  localparam MASK_STRIDE = 8;
  localparam COUNT_W = 8;
  localparam QUEUE_DEPTH = 16;
  localparam SETTINGS_W = CRB_FLT_SAT_W + 4 * CRB_FLT_REG_W + CRB_FLT_HOLDOFF_W + CRB_FLT_MERGE_W + 2 +
      CRB_ALT_SPAN_W;

  input logic clk;
  input logic rst_n;
  input logic [CRB_FLT_REG_W-1:0] regs_flt_mask;
  input logic [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  input logic [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  input logic [CRB_FREEZE_W-1:0] regs_span_freeze;
  input logic [SETTINGS_W-1:0] regs_settings;  // active set on the ports
  input logic [SETTINGS_W-1:0] frc_cfg_settings;  // copy the detectors read
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic [CRB_LANES-1:0] sfe_fullscale;
  input logic [CRB_SB_W-1:0] frc_flt_sb_s1;
  input logic [CRB_SB_W-1:0] frc_flt_sb_s2;
  input logic [CRB_LANES-1:0] frc_flt_full_s1;
  input logic sync_done;
  input logic tr_lol;
  input logic tr_lock;
  input logic [CRB_FAULT_KINDS_W-1:0] frc_flt_active;
  input logic frc_flt_span;
  input logic frc_ta_q;
  input logic frc_lol_close;
  input logic frc_beat_fault;
  input logic frc_lol_erase;
  input logic [CRB_FREEZE_W-1:0] frc_freeze;
  input logic frc_ta_mode;
  input logic frc_rec_done;
  input logic [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_first;
  input logic [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_last;
  input logic [CRB_SPANS-1:0] frc_rec_valid;
  input logic [CRB_SPAN_COUNT_W-1:0] frc_rec_count;

  wire valid = sfe_sb[CRB_SB_VALID];
  wire sos = valid & sfe_sb[CRB_SB_SOS];
  wire eos = valid & sfe_sb[CRB_SB_EOS];
  wire entry_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS];
  wire any_fault = (|frc_flt_active) | frc_flt_span;

  // EXPECTED FREEZE
  // Kept here from the masks alone: a freeze gathered on fault beats holds
  // for the holdoff of fault-free beats after the last of them. The output
  // carries the freeze of the beat that left the front end in the clock
  // before, and 0 after a clock with no beat.
  logic [CRB_FREEZE_W-1:0] beat_mask;
  logic [CRB_FREEZE_W-1:0] held_mask_q;
  logic [CRB_FLT_HOLDOFF_W-1:0] quiet_left_q;
  logic [CRB_FREEZE_W-1:0] held_mask;
  logic [CRB_FLT_HOLDOFF_W-1:0] quiet_left;
  logic [CRB_FREEZE_W-1:0] expect_freeze_q;

  always_comb begin
    beat_mask = frc_flt_span ? regs_span_freeze : '0;
    for (int kind = 0; kind < CRB_FAULT_KINDS_W; kind++) begin
      if (frc_flt_active[kind]) begin
        beat_mask |= regs_flt_mask[kind*MASK_STRIDE+:CRB_FREEZE_W];
      end
    end
    held_mask  = sos ? '0 : held_mask_q;
    quiet_left = sos ? '0 : quiet_left_q;
    if (any_fault) begin
      held_mask  = held_mask | beat_mask;
      quiet_left = regs_flt_holdoff;
    end else if (quiet_left != 0) begin
      quiet_left = quiet_left - 1'b1;
    end else begin
      held_mask = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_mask_q <= '0;
      quiet_left_q <= '0;
      expect_freeze_q <= '0;
    end else begin
      if (valid) begin
        held_mask_q  <= held_mask;
        quiet_left_q <= quiet_left;
      end
      expect_freeze_q <= valid ? held_mask : '0;
    end
  end

  // SECTOR RECORDS IN FLIGHT
  logic [COUNT_W-1:0] ends_q;
  logic [COUNT_W-1:0] lol_ends_q;
  logic [COUNT_W-1:0] posted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ends_q <= '0;
      lol_ends_q <= '0;
      posted_q <= '0;
    end else begin
      ends_q <= ends_q + COUNT_W'(eos);
      lol_ends_q <= lol_ends_q + COUNT_W'(frc_lol_close);
      posted_q <= posted_q + COUNT_W'(sync_done);
    end
  end

  wire [COUNT_W-1:0] waiting = ends_q - posted_q;
  wire [COUNT_W-1:0] lol_waiting = lol_ends_q - posted_q;

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // TIMING LOOP SECTOR FRAME
  // Loss of lock is taken for the sector now at the front-end output, which
  // holds only while timing recovery restarts its lock state on that beat.
  a_lol_restarts_with_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sos |=> !tr_lol && !tr_lock);

  // SETTINGS AT THE DETECTORS
  // The detectors read the active set one clock late. A beat at the
  // front-end output must still find the copy equal to the active set,
  // which holds because a commit is applied only on a drained clock.
  a_settings_current_at_beat :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> frc_cfg_settings == regs_settings);

  // Saturation is judged one stage before the front-end output.
  a_settings_current_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_flt_sb_s1[CRB_SB_VALID] |-> frc_cfg_settings == regs_settings);

  // REBUILT FRONT-END SIDEBAND AND FLAGS
  a_sideband_matches_front_end :
  assert property (@(posedge clk) disable iff (!rst_n) frc_flt_sb_s2 == sfe_sb);

  a_fullscale_matches_front_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(frc_flt_sb_s1[CRB_SB_VALID]) |-> sfe_fullscale == $past(frc_flt_full_s1));

  // FREEZE AND ASPERITY MODE
  a_freeze_held_through_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n) frc_freeze == expect_freeze_q);

  a_ta_mode_drops_at_entry :
  assert property (@(posedge clk) disable iff (!rst_n) entry_sos |=> !frc_ta_mode);

  a_ta_mode_only_with_asperity :
  assert property (@(posedge clk) disable iff (!rst_n) frc_ta_mode |-> frc_ta_q);

  // BEAT ERASURE
  a_fault_on_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frc_beat_fault |-> valid);

  a_span_beat_erased :
  assert property (@(posedge clk) disable iff (!rst_n) frc_flt_span |-> frc_beat_fault);

  a_erase_follows_mask :
  assert property (@(posedge clk) disable iff (!rst_n) frc_beat_fault |-> frc_flt_span ||
      (frc_flt_active[CRB_FAULT_SAT] && regs_flt_mask[CRB_FAULT_SAT*MASK_STRIDE+CRB_FLT_MASK_ERASE]) ||
      (frc_flt_active[CRB_FAULT_TA] && regs_flt_mask[CRB_FAULT_TA*MASK_STRIDE+CRB_FLT_MASK_ERASE]) ||
      (frc_flt_active[CRB_FAULT_DROP] && regs_flt_mask[CRB_FAULT_DROP*MASK_STRIDE+CRB_FLT_MASK_ERASE]) ||
      (frc_flt_active[CRB_FAULT_LOL] && regs_flt_mask[CRB_FAULT_LOL*MASK_STRIDE+CRB_FLT_MASK_ERASE]));

  // DECLARATION TO THE MAIN DETECTOR
  // A rise of tr_lol counts for the sector whose lock window is open, which
  // in the clock of a first beat is still the sector before. Its pulse
  // meets the beat then at the front-end output at the main detector input.
  logic lol_window_q;
  logic lol_before_q;
  int unsigned lol_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_window_q <= 1'b0;
      lol_before_q <= 1'b0;
      lol_since_reset <= 0;
    end else begin
      lol_window_q <= sos || (lol_window_q && !frc_lol_close);
      lol_before_q <= tr_lol;
      if (lol_since_reset < CRB_EQ_LATENCY) lol_since_reset <= lol_since_reset + 1;
    end
  end

  wire lol_declared = tr_lol && !lol_before_q && lol_window_q &&
      regs_flt_mask[CRB_FAULT_LOL*MASK_STRIDE+CRB_FLT_MASK_ERASE];

  // verilog_format: off
  a_lol_erase_at_detector :
  assert property (@(posedge clk) disable iff (!rst_n)
    lol_since_reset >= CRB_EQ_LATENCY |-> frc_lol_erase == $past(lol_declared, CRB_EQ_LATENCY));
  // verilog_format: on

  c_lol_erase :
  cover property (@(posedge clk) disable iff (!rst_n) frc_lol_erase);

  // DEFECT SPANS
  a_at_most_four_spans :
  assert property (@(posedge clk) disable iff (!rst_n) frc_rec_count <= CRB_SPANS);

  a_valid_spans_fill_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_rec_valid == CRB_SPANS'((1 << frc_rec_count) - 1));

  generate
    for (genvar slot = 0; slot < CRB_SPANS; slot++) begin : g_span
      wire [CRB_BEAT_IDX_W-1:0] first = frc_rec_first[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W];
      wire [CRB_BEAT_IDX_W-1:0] last = frc_rec_last[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W];

      a_span_first_before_last :
      assert property (@(posedge clk) disable iff (!rst_n) frc_rec_valid[slot] |-> first <= last);

      if (slot > 0) begin : g_order
        wire [CRB_BEAT_IDX_W-1:0] last_before = frc_rec_last[(slot-1)*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W];

        a_spans_in_order :
        assert property (@(posedge clk) disable iff (!rst_n) frc_rec_valid[slot] |-> last_before < first);
      end
    end
  endgenerate

  // SPAN MERGE
  // A defect run whose first active beat lies within FLT_SPAN_MERGE beats
  // of the last defect beat, and shares a kind with the span before,
  // continues that span. Its moved-back first beat is no later, so it
  // merges by the rule on the first beat too, and the count must not grow.
  logic [CRB_BEAT_IDX_W:0] merge_idx_q;
  logic [CRB_BEAT_IDX_W:0] merge_last_q;  // last defect beat of the sector
  logic [CRB_SPAN_KINDS_W-1:0] merge_kinds_q;  // kinds of the span it belongs to
  logic merge_seen_q;
  logic merge_prev_q;

  wire [CRB_SPAN_KINDS_W-1:0] beat_kinds = frc_flt_active[CRB_SPAN_KINDS_W-1:0];
  wire beat_defect = valid && (|beat_kinds);
  wire [CRB_BEAT_IDX_W:0] merge_idx = sos ? '0 : merge_idx_q;
  wire merge_seen = merge_seen_q && !sos;
  wire merge_prev = merge_prev_q && !sos;
  wire merge_due = beat_defect && !merge_prev && merge_seen &&
      ({1'b0, merge_idx} <= {1'b0, merge_last_q} + (CRB_BEAT_IDX_W + 2)'(regs_flt_span_merge)) &&
      (|(beat_kinds & merge_kinds_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_idx_q <= '0;
      merge_last_q <= '0;
      merge_kinds_q <= '0;
      merge_seen_q <= 1'b0;
      merge_prev_q <= 1'b0;
    end else if (valid) begin
      merge_idx_q  <= merge_idx + 1'b1;
      merge_prev_q <= beat_defect;
      merge_seen_q <= merge_seen || beat_defect;
      if (beat_defect) begin
        merge_last_q  <= merge_idx;
        merge_kinds_q <= (merge_prev || merge_due) ? merge_kinds_q | beat_kinds : beat_kinds;
      end
    end
  end

  a_span_merged :
  assert property (@(posedge clk) disable iff (!rst_n) merge_due |=> frc_rec_count == $past(frc_rec_count));

  c_span_merged :
  cover property (@(posedge clk) disable iff (!rst_n) merge_due && frc_rec_count != '0);

  a_record_after_live_end :
  assert property (@(posedge clk) disable iff (!rst_n) frc_rec_done |-> $past(
      eos && !sfe_sb[CRB_SB_REPLAY]
  ));

  // SECTOR STATUS
  // Each sector end leaves one record, its lock bits are written before
  // sync_done reads it, and sync_done reads each record once.
  a_status_once_per_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> lol_waiting != 0);

  a_lock_bits_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) lol_waiting <= waiting);

  a_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) waiting <= COUNT_W'(QUEUE_DEPTH));

  /* verilator lint_on SYNCASYNCNET */

endmodule
