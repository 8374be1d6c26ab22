// Span record ownership checks for the replay buffer controller.
module crb_frc_span_sva (
    input logic clk,
    input logic rst_n,
    input logic capt_first,
    input logic [7:0] seq_tag,
    input logic flt_rec_done,
    input logic [7:0] flt_rec_tag,
    input logic [4*13-1:0] flt_rec_first,
    input logic [4*13-1:0] flt_rec_last,
    input logic [3:0] flt_rec_valid,
    input logic held_valid,
    input logic held_decided,
    input logic held_overwrite,
    input logic [7:0] held_tag,
    input logic decide_now,
    input logic cap_overflow,
    input logic cap_active,
    input logic cap_done,
    input logic cap_discard,
    input logic [4*13-1:0] frc_span_first,
    input logic [4*13-1:0] frc_span_last,
    input logic [3:0] frc_span_valid
);

  localparam int REC_W = 2 * 4 * 13 + 4;

  // RECORD OF EACH CAPTURE
  // The first span record with a capture's tag after the capture starts is
  // that sector's own, because records leave the fault unit in sector order.
  logic [REC_W-1:0] rec_ref[256];
  logic rec_armed[256];
  logic rec_seen[256];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int tag = 0; tag < 256; tag++) begin
        rec_armed[tag] <= 1'b0;
        rec_seen[tag]  <= 1'b0;
      end
    end else begin
      if (flt_rec_done && rec_armed[flt_rec_tag]) begin
        rec_ref[flt_rec_tag] <= {flt_rec_first, flt_rec_last, flt_rec_valid};
        rec_seen[flt_rec_tag] <= 1'b1;
        rec_armed[flt_rec_tag] <= 1'b0;
      end
      if (capt_first) begin
        rec_armed[seq_tag] <= 1'b1;
        rec_seen[seq_tag]  <= 1'b0;
      end
    end
  end

  // OWNERSHIP
  a_record_before_status :
  assert property (@(posedge clk) disable iff (!rst_n) decide_now |-> rec_seen[held_tag]);

  a_held_spans_own :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid && held_decided |->
      {frc_span_first, frc_span_last, frc_span_valid} == rec_ref[held_tag]);

  // ORDER
  // The held sector stays held until its status is posted, whatever later
  // capture ends first, unless a capture overwrites its words.
  a_held_until_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_valid && !held_decided && !decide_now && !held_overwrite && !cap_overflow |=>
      held_valid && held_tag == $past(held_tag));

  a_wait_only_on_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_active && cap_done |-> held_valid && (!held_decided || $past(decide_now)));

  c_wait_taken :
  cover property (@(posedge clk) disable iff (!rst_n) cap_active && cap_done && decide_now && !cap_discard);

  c_wait_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) cap_active && cap_done && cap_discard);

endmodule
