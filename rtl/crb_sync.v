// Sync mark search, realignment and the decoder stream.
module crb_sync (
    clk,
    rst_n,
    vit_bits,
    vit_erase,
    vit_sb,
    frc_preempt,
    regs_sync_pattern,
    regs_sync_len,
    regs_sync_tol,
    regs_alt_sync_tol,
    regs_sync_win_start,
    regs_sync_win_len,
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
    sync_late,
    sync_replay,
    sync_fault,
    sync_abort,
    sync_tag,
    sync_pos,
    sync_bytes
);

  `include "crb_defs.vh"

  localparam LANE_W = $clog2(CRB_LANES);
  localparam BEAT_W = CRB_SYNC_WIN_W - LANE_W;
  localparam [LANE_W-1:0] LANE_LAST = {LANE_W{1'b1}};
  localparam [LANE_W-1:0] LANE_ONE = 1;
  localparam [CRB_SECTOR_BYTES_W-1:0] BYTES_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_LANES-1:0] vit_bits;
  input wire [CRB_LANES-1:0] vit_erase;
  input wire [CRB_SB_W-1:0] vit_sb;
  input wire frc_preempt;
  input wire [CRB_SYNC_PAT_W-1:0] regs_sync_pattern;
  input wire [CRB_SYNC_LEN_W-1:0] regs_sync_len;
  input wire [CRB_SYNC_TOL_W-1:0] regs_sync_tol;
  input wire [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol;
  input wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_start;
  input wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_len;
  input wire [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes;
  output reg [CRB_LANES-1:0] dec_nrz;
  output reg [CRB_LANES-1:0] dec_erasure;
  output reg dec_valid;
  output reg dec_first;
  output reg dec_last;
  output reg dec_replay;
  output reg dec_abort;
  output reg [CRB_TAG_W-1:0] dec_tag;
  output reg sync_done;
  output reg sync_found;
  output reg sync_miss;
  output reg sync_short;
  output reg sync_late;
  output reg sync_replay;
  output reg sync_fault;
  output reg sync_abort;  // the pass was pre-empted
  output reg [CRB_TAG_W-1:0] sync_tag;
  output reg [CRB_SYNC_WIN_W-1:0] sync_pos;
  output reg [CRB_SECTOR_BYTES_W-1:0] sync_bytes;

  // MARK SEARCH
  wire [CRB_LANES-1:0] sync_match_s2;
  wire [BEAT_W-1:0] sync_beat_s2;

  crb_sync_search u_search (
      .clk(clk),
      .rst_n(rst_n),
      .vit_bits(vit_bits),
      .vit_sb(vit_sb),
      .regs_sync_pattern(regs_sync_pattern),
      .regs_sync_len(regs_sync_len),
      .regs_sync_tol(regs_sync_tol),
      .regs_alt_sync_tol(regs_alt_sync_tol),
      .regs_sync_win_start(regs_sync_win_start),
      .regs_sync_win_len(regs_sync_win_len),
      .sync_match_s2(sync_match_s2),
      .sync_beat_s2(sync_beat_s2)
  );

  // BEAT DELAY TO THE SEARCH RESULT
  reg [CRB_LANES-1:0] sync_bits_s1;
  reg [CRB_LANES-1:0] sync_bits_s2;
  reg [CRB_LANES-1:0] sync_erase_s1;
  reg [CRB_LANES-1:0] sync_erase_s2;
  reg [ CRB_SB_W-1:0] sync_sb_s1;
  reg [ CRB_SB_W-1:0] sync_sb_s2;

  always @(posedge clk) begin
    sync_bits_s1  <= vit_bits;
    sync_bits_s2  <= sync_bits_s1;
    sync_erase_s1 <= vit_erase;
    sync_erase_s2 <= sync_erase_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_sb_s1 <= {CRB_SB_W{1'b0}};
      sync_sb_s2 <= {CRB_SB_W{1'b0}};
    end else begin
      sync_sb_s1 <= vit_sb;
      sync_sb_s2 <= sync_sb_s1;
    end
  end

  wire sync_valid_s2 = sync_sb_s2[CRB_SB_VALID];
  wire sync_sos_s2 = sync_valid_s2 && sync_sb_s2[CRB_SB_SOS];
  wire sync_eos_s2 = sync_valid_s2 && sync_sb_s2[CRB_SB_EOS];
  wire sync_replay_s2 = sync_sb_s2[CRB_SB_REPLAY];
  wire [CRB_TAG_W-1:0] sync_tag_s2 = sync_sb_s2[CRB_SB_TAG_LSB+:CRB_TAG_W];

  // SECTOR STATE
  reg sync_sec_found;
  reg sync_sec_complete;  // every byte delivered
  reg sync_sec_aborted;
  reg sync_sec_fault;
  reg sync_sec_replay;
  reg sync_sec_late;
  reg [CRB_TAG_W-1:0] sync_sec_tag;
  reg [CRB_SYNC_WIN_W-1:0] sync_sec_pos;
  reg [CRB_SECTOR_BYTES_W-1:0] sync_sec_count;  // beats delivered
  reg [CRB_SECTOR_BYTES_W-1:0] sync_sec_left;  // beats still to deliver
  reg [LANE_W-1:0] sync_shift;  // lane of the first data bit in its beat
  reg [CRB_LANES-1:0] sync_held_bits;
  reg [CRB_LANES-1:0] sync_held_erase;
  reg sync_tail;  // the held bits go out as the short last beat
  reg sync_abort_pend;  // a pre-empted replay pass is still arriving

  // FIRST MATCH
  reg sync_match_any;
  reg [LANE_W-1:0] sync_match_lane;
  integer lane;

  always @(*) begin
    sync_match_any  = |sync_match_s2;
    sync_match_lane = {LANE_W{1'b0}};
    for (lane = CRB_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (sync_match_s2[lane]) begin
        sync_match_lane = lane[LANE_W-1:0];
      end
    end
  end

  // FRAMING
  reg sync_found_now;
  reg sync_complete_now;
  reg sync_aborted_now;
  reg sync_fault_now;
  reg [CRB_SYNC_WIN_W-1:0] sync_pos_now;
  reg [CRB_SECTOR_BYTES_W-1:0] sync_count_now;
  reg [CRB_SECTOR_BYTES_W-1:0] sync_left_now;
  reg [LANE_W-1:0] sync_shift_now;
  reg [CRB_LANES-1:0] sync_held_bits_now;
  reg [CRB_LANES-1:0] sync_held_erase_now;
  reg [LANE_W-1:0] sync_shift_next;
  reg [CRB_LANES-1:0] sync_beat_bits;
  reg [CRB_LANES-1:0] sync_beat_erase;
  reg [CRB_LANES-1:0] sync_pad_mask;
  reg sync_emit;
  reg sync_emit_first;
  reg sync_emit_last;
  reg sync_emit_abort;
  reg [CRB_LANES-1:0] sync_emit_bits;
  reg [CRB_LANES-1:0] sync_emit_erase;
  reg sync_tail_next;
  reg sync_done_now;
  reg sync_short_now;
  reg sync_abort_req;
  reg sync_abort_pend_next;

  always @(*) begin
    // Per-sector state restarts on the first beat
    sync_found_now = sync_sos_s2 ? 1'b0 : sync_sec_found;
    sync_complete_now = sync_sos_s2 ? 1'b0 : sync_sec_complete;
    sync_aborted_now = sync_sos_s2 ? 1'b0 : sync_sec_aborted;
    sync_fault_now = (sync_sos_s2 ? 1'b0 : sync_sec_fault) || (sync_valid_s2 && sync_sb_s2[CRB_SB_FAULT]);
    sync_pos_now = sync_sec_pos;
    sync_count_now = sync_sos_s2 ? {CRB_SECTOR_BYTES_W{1'b0}} : sync_sec_count;
    sync_left_now = sync_sec_left;
    sync_shift_now = sync_shift;
    sync_held_bits_now = sync_held_bits;
    sync_held_erase_now = sync_held_erase;

    sync_emit = 1'b0;
    sync_emit_first = 1'b0;
    sync_emit_last = 1'b0;
    sync_emit_abort = 1'b0;
    sync_emit_bits = {CRB_LANES{1'b0}};
    sync_emit_erase = {CRB_LANES{1'b0}};
    sync_tail_next = 1'b0;
    sync_done_now = 1'b0;
    sync_short_now = 1'b0;

    // The pre-emption reaches this stage long before the rest of the pass,
    // so it is kept until the pass's end arrives.
    sync_abort_req = frc_preempt || sync_abort_pend;
    sync_abort_pend_next = sync_abort_req;

    // Realigned beat: held lanes of the last beat below the new lanes
    if (sync_shift == {LANE_W{1'b0}}) begin
      sync_beat_bits  = sync_bits_s2;
      sync_beat_erase = sync_erase_s2;
    end else begin
      sync_beat_bits  = sync_held_bits | (sync_bits_s2 << (CRB_LANES - sync_shift));
      sync_beat_erase = sync_held_erase | (sync_erase_s2 << (CRB_LANES - sync_shift));
    end

    // Missing lanes of a short beat
    sync_shift_next = sync_match_lane + LANE_ONE;
    sync_pad_mask   = ~({CRB_LANES{1'b1}} >> sync_shift);

    if (sync_tail) begin
      // Last bits of a short sector, one clock after its end
      sync_emit = 1'b1;
      sync_emit_first = (sync_sec_count == {CRB_SECTOR_BYTES_W{1'b0}});
      sync_emit_last = 1'b1;
      sync_emit_bits = sync_held_bits;
      sync_emit_erase = sync_held_erase | sync_pad_mask;
      sync_count_now = sync_sec_count + BYTES_ONE;
      sync_done_now = 1'b1;
      sync_short_now = 1'b1;
    end else if (sync_valid_s2) begin
      if (sync_replay_s2 && sync_abort_req && !sync_aborted_now && !sync_complete_now) begin
        // Pre-empted replay pass
        sync_aborted_now = 1'b1;
        if (sync_found_now && (sync_count_now != {CRB_SECTOR_BYTES_W{1'b0}})) begin
          sync_emit = 1'b1;
          sync_emit_last = 1'b1;
          sync_emit_abort = 1'b1;
          sync_emit_erase = {CRB_LANES{1'b1}};
          sync_count_now = sync_count_now + BYTES_ONE;
        end
      end else if (!sync_found_now && !sync_aborted_now) begin
        // Mark search
        if (sync_match_any) begin
          sync_found_now = 1'b1;
          sync_pos_now = {sync_beat_s2, sync_match_lane};
          sync_left_now = regs_sector_bytes;
          sync_shift_now = sync_shift_next;
          sync_held_bits_now = sync_bits_s2 >> sync_shift_next;
          sync_held_erase_now = sync_erase_s2 >> sync_shift_next;
          if (regs_sector_bytes == {CRB_SECTOR_BYTES_W{1'b0}}) begin
            sync_complete_now = 1'b1;
          end else if (sync_eos_s2) begin
            // A mark at the very end leaves only the bits after it
            sync_short_now = 1'b1;
            if (sync_match_lane != LANE_LAST) begin
              sync_emit = 1'b1;
              sync_emit_first = 1'b1;
              sync_emit_last = 1'b1;
              sync_emit_bits = sync_bits_s2 >> sync_shift_next;
              sync_emit_erase = (sync_erase_s2 >> sync_shift_next) | ~({CRB_LANES{1'b1}} >> sync_shift_next);
              sync_count_now = BYTES_ONE;
            end
          end
        end
      end else if (sync_found_now && !sync_complete_now && !sync_aborted_now) begin
        // Delivery
        sync_emit = 1'b1;
        sync_emit_first = (sync_count_now == {CRB_SECTOR_BYTES_W{1'b0}});
        sync_emit_last = (sync_left_now == BYTES_ONE);
        sync_emit_bits = sync_beat_bits;
        sync_emit_erase = sync_beat_erase;
        sync_count_now = sync_count_now + BYTES_ONE;
        sync_left_now = sync_left_now - BYTES_ONE;
        sync_held_bits_now = sync_bits_s2 >> sync_shift;
        sync_held_erase_now = sync_erase_s2 >> sync_shift;
        if (sync_emit_last) begin
          sync_complete_now = 1'b1;
        end else if (sync_eos_s2) begin
          sync_short_now = 1'b1;
          if (sync_shift == {LANE_W{1'b0}}) begin
            sync_emit_last = 1'b1;
          end else begin
            sync_tail_next = 1'b1;
          end
        end
      end

      if (sync_eos_s2 && !sync_tail_next) begin
        sync_done_now = 1'b1;
      end
      if (sync_eos_s2 && sync_replay_s2) begin
        sync_abort_pend_next = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_sec_found <= 1'b0;
      sync_sec_complete <= 1'b0;
      sync_sec_aborted <= 1'b0;
      sync_sec_fault <= 1'b0;
      sync_sec_replay <= 1'b0;
      sync_sec_late <= 1'b0;
      sync_sec_tag <= {CRB_TAG_W{1'b0}};
      sync_sec_pos <= {CRB_SYNC_WIN_W{1'b0}};
      sync_sec_count <= {CRB_SECTOR_BYTES_W{1'b0}};
      sync_sec_left <= {CRB_SECTOR_BYTES_W{1'b0}};
      sync_shift <= {LANE_W{1'b0}};
      sync_tail <= 1'b0;
      sync_abort_pend <= 1'b0;
    end else begin
      sync_tail <= sync_tail_next;
      sync_abort_pend <= sync_abort_pend_next;
      if (sync_valid_s2) begin
        sync_sec_found <= sync_found_now;
        sync_sec_complete <= sync_complete_now;
        sync_sec_aborted <= sync_aborted_now;
        sync_sec_fault <= sync_fault_now;
        sync_sec_replay <= sync_replay_s2;
        sync_sec_late <= sync_sb_s2[CRB_SB_LATE];
        sync_sec_tag <= sync_tag_s2;
        sync_sec_pos <= sync_pos_now;
        sync_sec_count <= sync_count_now;
        sync_sec_left <= sync_left_now;
        sync_shift <= sync_shift_now;
      end
    end
  end

  always @(posedge clk) begin
    if (sync_valid_s2) begin
      sync_held_bits  <= sync_held_bits_now;
      sync_held_erase <= sync_held_erase_now;
    end
  end

  // DECODER STREAM AND STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_nrz <= {CRB_LANES{1'b0}};
      dec_erasure <= {CRB_LANES{1'b0}};
      dec_valid <= 1'b0;
      dec_first <= 1'b0;
      dec_last <= 1'b0;
      dec_replay <= 1'b0;
      dec_abort <= 1'b0;
      dec_tag <= {CRB_TAG_W{1'b0}};
      sync_done <= 1'b0;
      sync_found <= 1'b0;
      sync_miss <= 1'b0;
      sync_short <= 1'b0;
      sync_late <= 1'b0;
      sync_replay <= 1'b0;
      sync_fault <= 1'b0;
      sync_abort <= 1'b0;
      sync_tag <= {CRB_TAG_W{1'b0}};
      sync_pos <= {CRB_SYNC_WIN_W{1'b0}};
      sync_bytes <= {CRB_SECTOR_BYTES_W{1'b0}};
    end else begin
      dec_valid <= sync_emit;
      dec_first <= sync_emit_first;
      dec_last <= sync_emit_last;
      dec_abort <= sync_emit_abort;
      dec_nrz <= sync_emit_bits;
      dec_erasure <= sync_emit_erase;
      dec_replay <= sync_emit && (sync_tail ? sync_sec_replay : sync_replay_s2);
      dec_tag <= sync_emit ? (sync_tail ? sync_sec_tag : sync_tag_s2) : {CRB_TAG_W{1'b0}};
      sync_done <= sync_done_now;
      if (sync_done_now) begin
        sync_found <= sync_found_now;
        sync_miss <= !sync_found_now && !sync_aborted_now;
        sync_short <= sync_short_now;
        sync_late <= sync_tail ? sync_sec_late : sync_sb_s2[CRB_SB_LATE];
        sync_replay <= sync_tail ? sync_sec_replay : sync_replay_s2;
        sync_fault <= sync_tail ? sync_sec_fault : sync_fault_now;
        sync_abort <= sync_tail ? sync_sec_aborted : sync_aborted_now;
        sync_tag <= sync_tail ? sync_sec_tag : sync_tag_s2;
        sync_pos <= sync_found_now ? sync_pos_now : {CRB_SYNC_WIN_W{1'b0}};
        sync_bytes <= sync_count_now;
      end
    end
  end

endmodule
