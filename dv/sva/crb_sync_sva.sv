// Decoder stream and sector status checks for crb_sync.
module crb_sync_sva (
    clk,
    rst_n,
    vit_sb,
    frc_preempt,
    regs_sector_bytes,
    dec_nrz,
    dec_erasure,
    dec_valid,
    dec_first,
    dec_last,
    dec_replay,
    dec_abort,
    dec_tag,
    sync_done,
    sync_found,
    sync_miss,
    sync_short,
    sync_replay,
    sync_abort,
    sync_tag,
    sync_bytes
);

  `include "crb_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CRB_SB_W-1:0] vit_sb;
  input logic frc_preempt;
  input logic [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes;
  input logic [CRB_LANES-1:0] dec_nrz;
  input logic [CRB_LANES-1:0] dec_erasure;
  input logic dec_valid;
  input logic dec_first;
  input logic dec_last;
  input logic dec_replay;
  input logic dec_abort;
  input logic [CRB_TAG_W-1:0] dec_tag;
  input logic sync_done;
  input logic sync_found;
  input logic sync_miss;
  input logic sync_short;
  input logic sync_replay;
  input logic sync_abort;
  input logic [CRB_TAG_W-1:0] sync_tag;
  input logic [CRB_SECTOR_BYTES_W-1:0] sync_bytes;

  localparam int LATENCY = 3;  // end beat in to status out, plus one for a short tail

  // PASS TRACKING
  logic pass_open;  // first beat sent, last not yet
  logic pass_replay;
  logic [CRB_TAG_W-1:0] pass_tag;
  int unsigned beats_since_done;
  logic preempt_since_done;
  logic preempt_open;  // a pre-emption not yet matched by a replay pass end
  logic abort_beat_seen;
  logic abort_beat_now;
  int unsigned beats_now;

  assign beats_now = beats_since_done + (dec_valid ? 1 : 0);
  assign abort_beat_now = abort_beat_seen || dec_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open <= 1'b0;
      pass_replay <= 1'b0;
      pass_tag <= '0;
      beats_since_done <= 0;
      preempt_since_done <= 1'b0;
      preempt_open <= 1'b0;
      abort_beat_seen <= 1'b0;
    end else begin
      if (frc_preempt) begin
        preempt_open <= 1'b1;
      end else if (sync_done && sync_replay) begin
        preempt_open <= 1'b0;
      end
      abort_beat_seen <= abort_beat_now && !sync_done;
      if (dec_valid) begin
        pass_open <= !dec_last;
      end
      if (dec_valid && dec_first) begin
        pass_replay <= dec_replay;
        pass_tag <= dec_tag;
      end
      if (sync_done) begin
        beats_since_done   <= 0;
        preempt_since_done <= 1'b0;
      end else begin
        beats_since_done <= beats_now;
        if (frc_preempt) begin
          preempt_since_done <= 1'b1;
        end
      end
    end
  end

  // DECODER STREAM
  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_first || dec_last || dec_abort) |-> dec_valid);

  a_idle_outputs_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !dec_valid |-> dec_nrz == '0 && dec_erasure == '0 && !dec_replay && dec_tag == '0);

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) pass_open |-> dec_valid);

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && !pass_open |-> dec_first);

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!rst_n) pass_open |-> !dec_first);

  a_abort_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort |-> dec_last && !dec_first);

  a_abort_erased :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort |-> dec_erasure == '1 && dec_nrz == '0);

  a_abort_replay_only :
  assert property (@(posedge clk) disable iff (!rst_n) dec_abort |-> dec_replay);

  a_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pass_open |-> dec_tag == pass_tag && dec_replay == pass_replay);

  // A pre-empted pass that has started ends in the next beat
  a_preempt_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_preempt && pass_open && pass_replay && !dec_last |=> dec_valid && dec_last);

  // STATUS
  a_status_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done |-> !(pass_open && !dec_valid) && !(dec_valid && !dec_last));

  a_found_or_miss :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> !(sync_found && sync_miss));

  a_short_needs_found :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done && sync_short |-> sync_found);

  a_miss_delivers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done && sync_miss |-> beats_now == 0);

  a_bytes_counted :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> 32'(sync_bytes) == beats_now);

  // A pre-empted pass reports the beats it sent before the cut
  a_full_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && sync_found && !sync_short && !preempt_since_done && !frc_preempt |-> sync_bytes == regs_sector_bytes);

  a_status_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && beats_now != 0 |-> sync_tag == (dec_valid ? dec_tag : pass_tag) && sync_replay == (dec_valid ? dec_replay : pass_replay));

  // Every sector end that enters leaves as exactly one status
  a_done_follows_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      vit_sb[CRB_SB_VALID] && vit_sb[CRB_SB_EOS] |-> ##[LATENCY:LATENCY+1] sync_done);

  a_done_has_end :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> $past(
      vit_sb[CRB_SB_VALID] && vit_sb[CRB_SB_EOS], LATENCY
  ) || $past(
      vit_sb[CRB_SB_VALID] && vit_sb[CRB_SB_EOS], LATENCY + 1
  ));

  // ABORT STATUS
  a_abort_replay_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && sync_abort |-> sync_replay && !sync_miss && !sync_short);

  a_abort_after_preempt :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && sync_abort |-> preempt_open);

  // A pass cut after its output started closed its stream with abort
  a_abort_closed_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && sync_abort && beats_now != 0 |-> abort_beat_now);

  a_abort_beat_reported :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done && abort_beat_now |-> sync_abort);

  c_short_beat :
  cover property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_last && dec_erasure[7]);

  c_short_no_beat :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done && sync_short && sync_bytes == 0);

  c_miss :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done && sync_miss);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) dec_abort);

  c_abort_before_output :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done && sync_abort && beats_now == 0);

endmodule
