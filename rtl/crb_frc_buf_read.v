// Replay reader that prefetches buffer words and offers raw beats to the interpolator.
module crb_frc_buf_read #(
    parameter BEAT_W = 48,
    parameter WORD_W = 256,
    parameter ADDR_W = 10,
    parameter IDX_W  = 13,
    parameter LIVE_W = 16
) (
    clk,
    rst_n,
    read_start,
    read_stop,
    read_start_addr,
    read_start_slot,
    read_beats,
    ram_rdata,
    itp_raw_ready,
    read_re,
    read_addr,
    frc_raw_valid,
    frc_raw_data,
    frc_raw_beat,
    frc_raw_last,
    frc_raw_live
);

  `include "crb_defs.vh"

  localparam WORD_BEATS = CRB_RAM_BEATS_PER_WORD;
  localparam SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_LAST = WORD_BEATS - 1;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [IDX_W-1:0] IDX_WORD = WORD_BEATS;
  localparam COUNT_W = 2;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [COUNT_W-1:0] COUNT_FULL = 2;

  input wire clk;
  input wire rst_n;
  input wire read_start;  // first clock of a pass
  input wire read_stop;  // the pass ended or was pre-empted
  input wire [ADDR_W-1:0] read_start_addr;  // stable during the pass
  input wire [SLOT_W-1:0] read_start_slot;  // slot of beat 0 in its word, stable during the pass
  input wire [IDX_W-1:0] read_beats;  // beats to read, stable during the pass
  input wire [WORD_W-1:0] ram_rdata;
  input wire itp_raw_ready;
  output wire read_re;
  output wire [ADDR_W-1:0] read_addr;
  output wire frc_raw_valid;
  output wire [BEAT_W-1:0] frc_raw_data;
  output wire [IDX_W-1:0] frc_raw_beat;
  output wire frc_raw_last;
  output wire [LIVE_W-1:0] frc_raw_live;

  // PASS STATE
  reg read_active;
  reg [IDX_W-1:0] read_fetch_beat;  // slot 0 of the next word to fetch, counted from the first word
  reg [ADDR_W-1:0] read_fetch_addr;
  reg read_pending;  // a word read is in flight
  reg [IDX_W-1:0] read_beat;  // next beat offered

  // WORD BUFFER
  // Two words: the one being offered and the one behind it. With one word
  // read per five beats and a read latency of one clock, two are enough for
  // one beat per clock.
  reg [WORD_W-1:0] read_word[0:1];
  reg read_head;  // word being offered
  reg [COUNT_W-1:0] read_count;  // words held
  reg [SLOT_W-1:0] read_slot;  // beat of the head word being offered

  wire read_take = frc_raw_valid && itp_raw_ready;
  wire read_word_done = read_take && ((read_slot == SLOT_LAST) || frc_raw_last);
  wire [IDX_W-1:0] read_end = read_beats + {{(IDX_W - SLOT_W) {1'b0}}, read_start_slot};
  wire read_more = read_active && (read_fetch_beat < read_end);
  wire [COUNT_W-1:0] read_held = read_count + (read_pending ? COUNT_ONE : {COUNT_W{1'b0}});

  assign read_re   = read_more && !read_stop && (read_held < COUNT_FULL);
  assign read_addr = read_fetch_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_fetch_beat <= {IDX_W{1'b0}};
      read_fetch_addr <= {ADDR_W{1'b0}};
      read_pending <= 1'b0;
      read_beat <= {IDX_W{1'b0}};
      read_head <= 1'b0;
      read_count <= {COUNT_W{1'b0}};
      read_slot <= {SLOT_W{1'b0}};
    end else if (read_stop || read_start) begin
      read_active <= read_start && !read_stop;
      read_fetch_beat <= {IDX_W{1'b0}};
      read_fetch_addr <= read_start_addr;
      read_pending <= 1'b0;
      read_beat <= {IDX_W{1'b0}};
      read_head <= 1'b0;
      read_count <= {COUNT_W{1'b0}};
      read_slot <= read_start_slot;
    end else begin
      read_pending <= read_re;
      if (read_re) begin
        read_fetch_beat <= read_fetch_beat + IDX_WORD;
        read_fetch_addr <= read_fetch_addr + ADDR_ONE;
      end
      read_count <= read_count + (read_pending ? COUNT_ONE : {COUNT_W{1'b0}})
          - (read_word_done ? COUNT_ONE : {COUNT_W{1'b0}});
      if (read_take) begin
        read_beat <= read_beat + IDX_ONE;
        read_slot <= read_word_done ? {SLOT_W{1'b0}} : read_slot + SLOT_ONE;
      end
      if (read_word_done) begin
        read_head <= !read_head;
      end
      if (read_take && frc_raw_last) begin
        read_active <= 1'b0;
      end
    end
  end

  // The returning word goes behind the head, or into the head when empty
  wire read_fill_slot = (read_count == {COUNT_W{1'b0}}) ? read_head : !read_head;

  always @(posedge clk) begin
    if (read_pending && !read_stop && !read_start) begin
      read_word[read_fill_slot] <= ram_rdata;
    end
  end

  // RAW BEAT
  wire [WORD_W-1:0] read_head_word = read_word[read_head];

  assign frc_raw_valid = read_active && (read_count != {COUNT_W{1'b0}});
  assign frc_raw_data  = read_head_word[read_slot*BEAT_W+:BEAT_W];
  assign frc_raw_beat  = read_beat;
  assign frc_raw_last  = (read_beat == read_beats - IDX_ONE);
  assign frc_raw_live  = read_head_word[WORD_BEATS*BEAT_W+:LIVE_W];

endmodule
