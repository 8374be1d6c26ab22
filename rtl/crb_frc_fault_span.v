// Defect span recorder for the sector at the front-end output.
module crb_frc_fault_span (
    clk,
    rst_n,
    frc_flt_valid,
    frc_flt_sos,
    frc_flt_eos,
    frc_flt_replay,
    frc_flt_tag,
    frc_span_distance,
    frc_span_kinds,
    frc_span_ta_raise,
    frc_span_drop_raise,
    frc_span_back_drop,
    frc_span_overflow_now,
    frc_rec_done,
    frc_rec_tag,
    frc_rec_first,
    frc_rec_last,
    frc_rec_valid,
    frc_rec_kinds,
    frc_rec_count,
    frc_rec_overflow
);

  `include "crb_defs.vh"

  localparam [CRB_BEAT_IDX_W-1:0] IDX_ONE = 1;
  localparam [CRB_BEAT_IDX_W-1:0] IDX_MAX = {CRB_BEAT_IDX_W{1'b1}};
  localparam [CRB_SPAN_COUNT_W-1:0] COUNT_ONE = 1;
  localparam [CRB_SPAN_COUNT_W-1:0] COUNT_FULL = CRB_SPANS;

  input wire clk;
  input wire rst_n;
  input wire frc_flt_valid;
  input wire frc_flt_sos;
  input wire frc_flt_eos;
  input wire frc_flt_replay;
  input wire [CRB_TAG_W-1:0] frc_flt_tag;
  input wire [CRB_FLT_MERGE_W-1:0] frc_span_distance;  // merge distance in beats
  input wire [CRB_SPAN_KINDS_W-1:0] frc_span_kinds;  // faults active on the beat
  input wire frc_span_ta_raise;
  input wire frc_span_drop_raise;
  input wire [CRB_BEAT_IDX_W-1:0] frc_span_back_drop;  // low beats before a dropout is raised
  output wire frc_span_overflow_now;  // sector overflow including this beat
  output reg frc_rec_done;
  output reg [CRB_TAG_W-1:0] frc_rec_tag;
  output reg [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_first;
  output reg [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_last;
  output wire [CRB_SPANS-1:0] frc_rec_valid;
  output reg [CRB_SPANS*CRB_SPAN_KINDS_W-1:0] frc_rec_kinds;
  output reg [CRB_SPAN_COUNT_W-1:0] frc_rec_count;
  output reg frc_rec_overflow;

  genvar slot;

  // BEAT INDEX
  reg  [CRB_BEAT_IDX_W-1:0] frc_span_idx_q;

  wire [CRB_BEAT_IDX_W-1:0] frc_span_idx = frc_flt_sos ? {CRB_BEAT_IDX_W{1'b0}} : frc_span_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_span_idx_q <= {CRB_BEAT_IDX_W{1'b0}};
    end else if (frc_flt_valid) begin
      frc_span_idx_q <= (frc_span_idx == IDX_MAX) ? IDX_MAX : frc_span_idx + IDX_ONE;
    end
  end

  // SPAN STATE
  reg frc_span_open_q;  // the last beat was inside a span
  reg frc_span_kept_q;  // the last span has a slot
  reg [CRB_BEAT_IDX_W-1:0] frc_span_floor_q;  // first beat after the last span
  reg [CRB_BEAT_IDX_W:0] frc_span_reach_q;  // last beat a new span may start on to merge
  reg [CRB_SPAN_KINDS_W-1:0] frc_span_prev_kinds_q;  // kinds of the last span

  wire frc_span_defect = |frc_span_kinds;
  wire frc_span_open_prev = frc_span_open_q & ~frc_flt_sos;
  wire [CRB_SPAN_COUNT_W-1:0] frc_span_count_base = frc_flt_sos ? {CRB_SPAN_COUNT_W{1'b0}} : frc_rec_count;
  wire frc_span_overflow_base = frc_rec_overflow & ~frc_flt_sos;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_floor = frc_flt_sos ? {CRB_BEAT_IDX_W{1'b0}} : frc_span_floor_q;
  wire frc_span_room = frc_span_count_base < COUNT_FULL;

  // FIRST BEAT
  // A dropout is known only after its low beats and an asperity measure
  // spans two beats, so the first beat is moved back to where the defect
  // began, but never into the span before. The three moved beats are formed
  // from registers alone and the raise flags only pick one, to keep the
  // detectors off this path.
  wire [CRB_BEAT_IDX_W-1:0] frc_span_back_both = (frc_span_back_drop == {CRB_BEAT_IDX_W{1'b0}}) ?
      IDX_ONE : frc_span_back_drop;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_less_drop = (frc_span_back_drop > frc_span_idx) ?
      {CRB_BEAT_IDX_W{1'b0}} : frc_span_idx - frc_span_back_drop;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_less_ta = (frc_span_idx == {CRB_BEAT_IDX_W{1'b0}}) ?
      {CRB_BEAT_IDX_W{1'b0}} : frc_span_idx - IDX_ONE;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_less_both = (frc_span_back_both > frc_span_idx) ?
      {CRB_BEAT_IDX_W{1'b0}} : frc_span_idx - frc_span_back_both;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_from_drop = (frc_span_less_drop < frc_span_floor) ?
      frc_span_floor : frc_span_less_drop;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_from_ta = (frc_span_less_ta < frc_span_floor) ?
      frc_span_floor : frc_span_less_ta;
  wire [CRB_BEAT_IDX_W-1:0] frc_span_from_both = (frc_span_less_both < frc_span_floor) ?
      frc_span_floor : frc_span_less_both;

  wire [CRB_BEAT_IDX_W-1:0] frc_span_first = frc_span_drop_raise ?
      (frc_span_ta_raise ? frc_span_from_both : frc_span_from_drop) :
      (frc_span_ta_raise ? frc_span_from_ta : frc_span_idx);

  // MERGE
  // A defect that starts within the merge distance after the last span and
  // shares a kind with it continues that span, recorded or dropped. The
  // reach is the last span's last beat plus the distance, so a distance of 0
  // never merges.
  wire frc_span_near_drop = {1'b0, frc_span_from_drop} <= frc_span_reach_q;
  wire frc_span_near_ta = {1'b0, frc_span_from_ta} <= frc_span_reach_q;
  wire frc_span_near_both = {1'b0, frc_span_from_both} <= frc_span_reach_q;
  wire frc_span_near_idx = {1'b0, frc_span_idx} <= frc_span_reach_q;
  wire frc_span_near = frc_span_drop_raise ?
      (frc_span_ta_raise ? frc_span_near_both : frc_span_near_drop) :
      (frc_span_ta_raise ? frc_span_near_ta : frc_span_near_idx);
  wire frc_span_same = |(frc_span_kinds & frc_span_prev_kinds_q);
  wire frc_span_merge = frc_span_defect & ~frc_span_open_prev &
      (frc_span_count_base != {CRB_SPAN_COUNT_W{1'b0}}) & frc_span_near & frc_span_same;

  wire frc_span_start = frc_span_defect & ~frc_span_open_prev & ~frc_span_merge;
  wire frc_span_new = frc_span_start & frc_span_room;
  wire frc_span_extend = frc_span_defect & (frc_span_open_prev | frc_span_merge) & frc_span_kept_q;
  wire [CRB_BEAT_IDX_W:0] frc_span_reach = {1'b0, frc_span_idx} +
      {{(CRB_BEAT_IDX_W + 1 - CRB_FLT_MERGE_W) {1'b0}}, frc_span_distance} - {{CRB_BEAT_IDX_W{1'b0}}, 1'b1};

  assign frc_span_overflow_now = frc_span_overflow_base | (frc_span_start & ~frc_span_room);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_span_open_q <= 1'b0;
      frc_span_kept_q <= 1'b0;
      frc_span_floor_q <= {CRB_BEAT_IDX_W{1'b0}};
      frc_span_reach_q <= {(CRB_BEAT_IDX_W + 1) {1'b0}};
      frc_span_prev_kinds_q <= {CRB_SPAN_KINDS_W{1'b0}};
      frc_rec_count <= {CRB_SPAN_COUNT_W{1'b0}};
      frc_rec_overflow <= 1'b0;
    end else if (frc_flt_valid) begin
      frc_span_open_q  <= frc_span_defect;
      frc_span_kept_q  <= frc_span_start ? frc_span_room : frc_span_kept_q;
      frc_span_floor_q <= (frc_span_open_prev && !frc_span_defect) ? frc_span_idx : frc_span_floor;
      if (frc_span_open_prev && !frc_span_defect) begin
        frc_span_reach_q <= frc_span_reach;
      end
      if (frc_span_start) begin
        frc_span_prev_kinds_q <= frc_span_kinds;
      end else if (frc_span_defect) begin
        frc_span_prev_kinds_q <= frc_span_prev_kinds_q | frc_span_kinds;
      end
      frc_rec_count <= frc_span_count_base + (frc_span_new ? COUNT_ONE : {CRB_SPAN_COUNT_W{1'b0}});
      frc_rec_overflow <= frc_span_overflow_now;
    end
  end

  // SPAN SLOTS
  generate
    for (slot = 0; slot < CRB_SPANS; slot = slot + 1) begin : g_slot
      wire frc_slot_new = frc_span_new && (frc_span_count_base == slot);
      wire frc_slot_extend = frc_span_extend && (frc_span_count_base == slot + 1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frc_rec_first[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= {CRB_BEAT_IDX_W{1'b0}};
          frc_rec_last[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= {CRB_BEAT_IDX_W{1'b0}};
          frc_rec_kinds[slot*CRB_SPAN_KINDS_W+:CRB_SPAN_KINDS_W] <= {CRB_SPAN_KINDS_W{1'b0}};
        end else if (frc_flt_valid) begin
          if (frc_slot_new) begin
            frc_rec_first[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= frc_span_first;
            frc_rec_last[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= frc_span_idx;
            frc_rec_kinds[slot*CRB_SPAN_KINDS_W+:CRB_SPAN_KINDS_W] <= frc_span_kinds;
          end else if (frc_slot_extend) begin
            frc_rec_last[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= frc_span_idx;
            frc_rec_kinds[slot*CRB_SPAN_KINDS_W+:CRB_SPAN_KINDS_W] <=
                frc_rec_kinds[slot*CRB_SPAN_KINDS_W+:CRB_SPAN_KINDS_W] | frc_span_kinds;
          end else if (frc_flt_sos) begin
            frc_rec_first[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= {CRB_BEAT_IDX_W{1'b0}};
            frc_rec_last[slot*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] <= {CRB_BEAT_IDX_W{1'b0}};
            frc_rec_kinds[slot*CRB_SPAN_KINDS_W+:CRB_SPAN_KINDS_W] <= {CRB_SPAN_KINDS_W{1'b0}};
          end
        end
      end

      assign frc_rec_valid[slot] = frc_rec_count > slot;
    end
  endgenerate

  // RECORD HANDOFF
  // The record is complete in the clock after a live sector's last beat
  // and stays until the next sector reaches this stage.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_rec_done <= 1'b0;
      frc_rec_tag  <= {CRB_TAG_W{1'b0}};
    end else begin
      frc_rec_done <= frc_flt_eos & ~frc_flt_replay;
      if (frc_flt_sos) begin
        frc_rec_tag <= frc_flt_tag;
      end
    end
  end

endmodule
