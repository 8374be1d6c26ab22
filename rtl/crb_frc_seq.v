// Sector sequencer for the read gate, minimum gap, late start, tags and drained state.
module crb_frc_seq (
    clk,
    rst_n,
    adc_data,
    read_gate,
    sync_done,
    frc_tag_skip,
    frc_skip_tag,
    rpl_beat,
    rpl_sos,
    rpl_eos,
    rpl_busy,
    rpl_tag,
    frc_adc_data,
    frc_sb,
    frc_drained,
    frc_late_event,
    frc_in_sector,
    frc_next_tag,
    frc_gap_met
);

  `include "crb_defs.vh"

  localparam GAP_W = 4;
  localparam [GAP_W-1:0] GAP_ONE = 1;
  localparam [GAP_W-1:0] GAP_MET = CRB_MIN_GAP;
  localparam FLIGHT_W = 7;  // sectors between the ADC input and sync_done
  localparam [FLIGHT_W-1:0] FLIGHT_ONE = 1;
  localparam [CRB_TAG_W-1:0] TAG_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] adc_data;
  input wire read_gate;
  input wire sync_done;
  input wire frc_tag_skip;  // a locked sector holds frc_skip_tag
  input wire [CRB_TAG_W-1:0] frc_skip_tag;
  input wire rpl_beat;  // replay beat from the interpolator this clock
  input wire rpl_sos;
  input wire rpl_eos;
  input wire rpl_busy;  // a replay pass owns the front-end input
  input wire [CRB_TAG_W-1:0] rpl_tag;
  output reg [CRB_ADC_BUS_W-1:0] frc_adc_data;
  output reg [CRB_SB_W-1:0] frc_sb;
  output reg frc_drained;
  output reg frc_late_event;
  output reg frc_in_sector;
  output wire [CRB_TAG_W-1:0] frc_next_tag;
  output wire frc_gap_met;

  // SAMPLED BEAT
  reg [CRB_ADC_BUS_W-1:0] frc_adc_s1;
  reg frc_live_s1;  // the beat in s1 belongs to a live sector
  reg frc_sos_s1;
  reg frc_late_s1;
  reg [CRB_TAG_W-1:0] frc_tag_s1;

  // SEQUENCER STATE
  reg frc_gate_prev;
  reg [GAP_W-1:0] frc_gap_cnt;  // distance of the port beat from the last end
  reg frc_rise_pending;  // gate rose inside the gap
  reg [CRB_TAG_W-1:0] frc_tag_next;
  reg [FLIGHT_W-1:0] frc_flight_cnt;

  // START AND END
  // The s1 beat is the last of its sector when the gate sampled after it is
  // low, so the end is known one clock after the beat was sampled. A replay
  // beat taken this clock enters the front end in the same clock as an s1
  // beat would.
  wire frc_live_end = frc_live_s1 && !read_gate;
  wire frc_rpl_end = rpl_beat && rpl_eos;
  wire frc_sector_end = frc_live_end || frc_rpl_end;
  wire [GAP_W-1:0] frc_gap_dist = frc_sector_end ? GAP_ONE : frc_gap_cnt;
  wire frc_gap_open = (frc_gap_dist == GAP_MET);

  // A read gate that rises while a replay pass runs waits for the gap after
  // the replay's last beat, so it counts as a rise inside the gap.
  assign frc_gap_met = frc_gap_open && !rpl_busy;
  wire frc_rise = read_gate && !frc_gate_prev;
  wire frc_start = frc_gap_met && read_gate && (frc_rise || frc_rise_pending) && !frc_live_s1;
  wire frc_late_now = frc_gap_met && frc_rise_pending;
  wire frc_live_next = frc_start || (frc_live_s1 && read_gate);

  // TAG COUNTER
  wire [CRB_TAG_W-1:0] frc_tag_pick = (frc_tag_skip && (frc_tag_next == frc_skip_tag)) ?
      frc_tag_next + TAG_ONE : frc_tag_next;
  wire [CRB_TAG_W-1:0] frc_tag_after = frc_tag_pick + TAG_ONE;
  wire frc_tag_after_skip = frc_tag_skip && (frc_tag_after == frc_skip_tag);

  // SECTORS IN FLIGHT
  wire frc_enter = frc_start || (rpl_beat && rpl_sos);
  wire [FLIGHT_W-1:0] frc_flight_next = frc_flight_cnt + (frc_enter ? FLIGHT_ONE : {FLIGHT_W{1'b0}})
      - (sync_done ? FLIGHT_ONE : {FLIGHT_W{1'b0}});

  // A gate already high at reset release shows no rising edge. Any rise
  // inside the gap makes the sector at the gap end a late one, even when
  // the gate dropped and rose again exactly as the gap ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_gate_prev <= 1'b1;
      frc_gap_cnt <= GAP_MET;
      frc_rise_pending <= 1'b0;
      frc_tag_next <= {CRB_TAG_W{1'b0}};
      frc_flight_cnt <= {FLIGHT_W{1'b0}};
    end else begin
      frc_gate_prev <= read_gate;
      frc_gap_cnt <= frc_gap_open ? GAP_MET : frc_gap_dist + GAP_ONE;
      frc_rise_pending <= !frc_gap_met && (frc_rise_pending || frc_rise);
      if (frc_start) begin
        frc_tag_next <= frc_tag_after_skip ? frc_tag_after + TAG_ONE : frc_tag_after;
      end else begin
        frc_tag_next <= frc_tag_pick;
      end
      frc_flight_cnt <= frc_flight_next;
    end
  end

  // S1 BEAT
  always @(posedge clk) begin
    frc_adc_s1 <= adc_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_live_s1 <= 1'b0;
      frc_sos_s1  <= 1'b0;
      frc_late_s1 <= 1'b0;
      frc_tag_s1  <= {CRB_TAG_W{1'b0}};
    end else begin
      frc_live_s1 <= frc_live_next;
      frc_sos_s1  <= frc_start;
      if (frc_start) begin
        frc_late_s1 <= frc_rise_pending;
        frc_tag_s1  <= frc_tag_pick;
      end
    end
  end

  // BEAT ENTERING THE FRONT END
  always @(posedge clk) begin
    frc_adc_data <= frc_adc_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_sb <= {CRB_SB_W{1'b0}};
      frc_drained <= 1'b1;
      frc_late_event <= 1'b0;
      frc_in_sector <= 1'b0;
    end else begin
      frc_sb <= {CRB_SB_W{1'b0}};
      frc_sb[CRB_SB_VALID] <= frc_live_s1 || rpl_beat;
      frc_sb[CRB_SB_SOS] <= frc_live_s1 ? frc_sos_s1 : rpl_beat && rpl_sos;
      frc_sb[CRB_SB_EOS] <= frc_sector_end;
      frc_sb[CRB_SB_REPLAY] <= !frc_live_s1 && rpl_beat;
      if (frc_live_s1) begin
        frc_sb[CRB_SB_TAG_LSB+:CRB_TAG_W] <= frc_tag_s1;
      end else if (rpl_beat) begin
        frc_sb[CRB_SB_TAG_LSB+:CRB_TAG_W] <= rpl_tag;
      end
      frc_sb[CRB_SB_LATE] <= frc_live_s1 && frc_late_s1;
      frc_drained <= (frc_flight_next == {FLIGHT_W{1'b0}});
      frc_late_event <= frc_late_now;
      frc_in_sector <= frc_live_next;
    end
  end

  assign frc_next_tag = frc_tag_next;

endmodule
