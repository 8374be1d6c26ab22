// Capture tail that goes on writing the beats that follow a captured sector.
module crb_frc_buf_tail #(
    parameter IDX_W = 13,
    parameter TAIL_W = 5,  // narrower than IDX_W
    parameter SLOT_W = 3,
    parameter WORD_BEATS = 5
) (
    clk,
    rst_n,
    regs_capt_tail,
    cap_beat,
    cap_last,
    cap_room,
    cap_stop,
    cap_stop_write,
    cap_done,
    str_slot,
    tail_on,
    tail_beats,
    str_beat,
    str_last,
    str_kill
);

  localparam [TAIL_W-1:0] TAIL_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_LAST = WORD_BEATS - 1;

  input wire clk;
  input wire rst_n;
  input wire [TAIL_W-1:0] regs_capt_tail;
  input wire cap_beat;  // the capture takes a sector beat
  input wire cap_last;  // that beat is the sector's last
  input wire [IDX_W-1:0] cap_room;  // buffer beats left after that beat
  input wire cap_stop;  // the capture is discarded or overflows
  input wire cap_stop_write;  // equals cap_stop, for the write strobe
  input wire cap_done;  // the capture has taken its last sector beat
  input wire [SLOT_W-1:0] str_slot;  // slot of the beat written now
  output wire tail_on;  // a tail beat is written this clock unless cut
  output wire [IDX_W-1:0] tail_beats;  // tail granted to a capture ending now
  output wire str_beat;  // the packer takes the beat on frc_adc_data
  output wire str_last;  // and closes its word with it
  output wire str_kill;  // the packer drops the word being written

  // TAIL LENGTH
  // The tail stops where the buffer would wrap onto the capture's own first word.
  wire [IDX_W-1:0] tail_want = {{(IDX_W - TAIL_W) {1'b0}}, regs_capt_tail};
  wire tail_short = (cap_room < tail_want);
  assign tail_beats = tail_short ? cap_room : tail_want;

  // EARLIER TAIL
  // A capture that ends while the tail of the sector before is written takes
  // over the count, and tail_early keeps the rest of the earlier tail under it.
  reg [TAIL_W-1:0] tail_count;
  reg [TAIL_W-1:0] tail_early;
  wire tail_early_on = (tail_early != {TAIL_W{1'b0}});

  // TAIL COUNT
  // A capture discarded while it waits takes its own tail with it, and the
  // rest of the earlier tail then takes over the count again. A capture that
  // starts inside the tail of the sector before shares the beats, so a
  // discard of that capture while it runs leaves the tail running.
  wire tail_cut = cap_stop && cap_done;
  wire tail_beat = tail_on && !(tail_cut && !tail_early_on);
  wire [TAIL_W-1:0] tail_left = tail_cut ? tail_early : tail_count;
  wire [TAIL_W-1:0] tail_grant = tail_short ? cap_room[TAIL_W-1:0] : regs_capt_tail;
  wire [TAIL_W-1:0] tail_left_next = cap_last ? tail_grant : tail_beat ? tail_left - TAIL_ONE : {TAIL_W{1'b0}};

  // SHARED WORDS
  // Beats of an earlier tail can share a word with a later capture's own
  // beats. When that capture is discarded the word is still written, so one
  // more beat closes it where nothing else will, and the word being written
  // is dropped only when it holds no such beat.
  reg tail_word_kept;  // the open word holds a beat that a discard keeps
  reg tail_write_kept;  // and so does the word written in this clock
  wire tail_keep_beat = tail_beat && (!cap_done || tail_early_on);
  wire tail_close = cap_stop && !tail_beat && tail_word_kept;
  wire tail_word_end = str_beat && ((str_slot == SLOT_LAST) || str_last);
  wire tail_word_keeps = tail_word_kept || tail_keep_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_count <= {TAIL_W{1'b0}};
      tail_early <= {TAIL_W{1'b0}};
      tail_word_kept <= 1'b0;
      tail_write_kept <= 1'b0;
    end else begin
      tail_count <= tail_left_next;
      tail_early <= cap_last ? (tail_on ? tail_count - TAIL_ONE : {TAIL_W{1'b0}}) :
          tail_early_on ? tail_early - TAIL_ONE : {TAIL_W{1'b0}};
      if (str_beat) begin
        tail_word_kept <= tail_word_keeps && !tail_word_end;
      end
      tail_write_kept <= tail_word_end && tail_word_keeps;
    end
  end

  assign tail_on  = (tail_count != {TAIL_W{1'b0}});

  // WRITE STREAM
  assign str_beat = cap_beat || tail_beat || tail_close;
  assign str_last = str_beat && !(cap_beat && !cap_last) && (tail_left_next == {TAIL_W{1'b0}});
  assign str_kill = cap_stop_write && !tail_write_kept;

endmodule
