// Capture packer that writes five live beats into each replay buffer word.
module crb_frc_buf_capt #(
    parameter BEAT_W = 48,
    parameter WORD_W = 256,
    parameter ADDR_W = 10,
    parameter LIVE_W = 16
) (
    clk,
    rst_n,
    capt_beat,
    capt_first,
    capt_last,
    capt_data,
    capt_live,
    capt_slew,
    capt_start_addr,
    capt_kill,
    capt_open_word,
    capt_open_addr,
    capt_slot_now,
    capt_we,
    capt_addr,
    capt_wdata
);

  `include "crb_defs.vh"

  localparam WORD_BEATS = CRB_RAM_BEATS_PER_WORD;
  localparam SLOT_W = 3;
  localparam [SLOT_W-1:0] SLOT_LAST = WORD_BEATS - 1;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_LIVE = CRB_LIVE_PHASE_SLOT;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam PAD_W = WORD_W - WORD_BEATS * BEAT_W - LIVE_W;

  input wire clk;
  input wire rst_n;
  input wire capt_beat;  // a beat of the capture or its tail is on frc_adc_data
  input wire capt_first;  // the beat opens a new word at capt_start_addr
  input wire capt_last;  // the beat is the last one written
  input wire [BEAT_W-1:0] capt_data;
  input wire [LIVE_W-1:0] capt_live;  // live phase of the beat
  input wire capt_slew;  // the beat is the capture's slew beat
  input wire [ADDR_W-1:0] capt_start_addr;  // used with capt_first
  input wire capt_kill;  // drop the word being written
  output wire capt_open_word;  // this beat is the first of its word
  output wire [ADDR_W-1:0] capt_open_addr;  // word of this beat
  output wire [SLOT_W-1:0] capt_slot_now;  // slot of this beat
  output wire capt_we;
  output reg [ADDR_W-1:0] capt_addr;
  output wire [WORD_W-1:0] capt_wdata;

  // PACKING
  reg [SLOT_W-1:0] capt_slot;  // slot of the next beat in its word
  reg [BEAT_W-1:0] capt_pack[0:WORD_BEATS-1];
  reg [LIVE_W-1:0] capt_live_q;
  reg [ADDR_W-1:0] capt_word_addr;  // word that the next beat goes to
  reg capt_we_q;

  assign capt_slot_now = capt_first ? {SLOT_W{1'b0}} : capt_slot;
  wire [ADDR_W-1:0] capt_addr_now = capt_first ? capt_start_addr : capt_word_addr;
  assign capt_open_word = capt_beat && (capt_slot_now == {SLOT_W{1'b0}});
  assign capt_open_addr = capt_addr_now;

  wire capt_word_full = capt_beat && ((capt_slot_now == SLOT_LAST) || capt_last);

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capt_slot <= {SLOT_W{1'b0}};
      capt_word_addr <= {ADDR_W{1'b0}};
      capt_we_q <= 1'b0;
      capt_addr <= {ADDR_W{1'b0}};
    end else begin
      capt_we_q <= capt_word_full;
      if (capt_beat) begin
        capt_slot <= (capt_slot_now == SLOT_LAST) ? {SLOT_W{1'b0}} : capt_slot_now + SLOT_ONE;
        capt_word_addr <= capt_word_full ? capt_addr_now + ADDR_ONE : capt_addr_now;
        capt_addr <= capt_addr_now;
      end
    end
  end

  // Slots past the last beat of a short word keep stale data, which the
  // reader never offers because it stops at the captured beat count.
  always @(posedge clk) begin
    for (slot = 0; slot < WORD_BEATS; slot = slot + 1) begin
      if (capt_beat && (capt_slot_now == slot[SLOT_W-1:0])) begin
        capt_pack[slot] <= capt_data;
      end
    end
  end

  // LIVE PHASE OF THE WORD
  // Every slot up to the kept one overwrites the value, so a word that ends
  // before that slot keeps its last beat's phase. A slew beat past that slot
  // overwrites it too, because the earlier beats of its word may still lie
  // inside the live slew.
  always @(posedge clk) begin
    if (capt_beat && ((capt_slot_now <= SLOT_LIVE) || capt_slew)) begin
      capt_live_q <= capt_live;
    end
  end

  // WRITE
  assign capt_we = capt_we_q && !capt_kill;

  generate
    if (PAD_W > 0) begin : g_pad
      assign capt_wdata = {
        {PAD_W{1'b0}},
        capt_live_q,
        capt_pack[4],
        capt_pack[3],
        capt_pack[2],
        capt_pack[1],
        capt_pack[0]
      };
    end else begin : g_no_pad
      assign capt_wdata = {
        capt_live_q, capt_pack[4], capt_pack[3], capt_pack[2], capt_pack[1], capt_pack[0]
      };
    end
  endgenerate

endmodule
