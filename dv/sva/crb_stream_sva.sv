// Sector stream rules at one unit boundary.
module crb_stream_sva #(
    parameter int MIN_GAP = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] stream_sb
);

  `include "crb_defs.vh"

  logic valid;
  logic sos;
  logic eos;
  logic replay;
  logic late;
  logic [CRB_TAG_W-1:0] tag;

  assign valid = stream_sb[CRB_SB_VALID];
  assign sos = stream_sb[CRB_SB_SOS];
  assign eos = stream_sb[CRB_SB_EOS];
  assign replay = stream_sb[CRB_SB_REPLAY];
  assign late = stream_sb[CRB_SB_LATE];
  assign tag = stream_sb[CRB_SB_TAG_LSB+:CRB_TAG_W];

  // SECTOR TRACKING
  logic in_sector;  // after a first beat whose last beat has not come yet
  logic seen_end;
  int unsigned since_end;
  logic sector_replay;
  logic sector_late;
  logic [CRB_TAG_W-1:0] sector_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector <= 1'b0;
      seen_end <= 1'b0;
      since_end <= 0;
      sector_replay <= 1'b0;
      sector_late <= 1'b0;
      sector_tag <= '0;
    end else begin
      if (valid && sos) begin
        sector_replay <= replay;
        sector_late <= late;
        sector_tag <= tag;
      end
      if (valid) begin
        in_sector <= !eos;
      end
      if (valid && eos) begin
        seen_end  <= 1'b1;
        since_end <= 1;
      end else if (since_end < MIN_GAP) begin
        since_end <= since_end + 1;
      end
    end
  end

  // FRAMING
  a_sos_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sos |-> valid);

  a_eos_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eos |-> valid);

  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_sector |-> valid);

  a_starts_with_sos :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !in_sector |-> sos);

  a_no_sos_inside :
  assert property (@(posedge clk) disable iff (!rst_n) in_sector |-> !sos);

  a_min_gap :
  assert property (@(posedge clk) disable iff (!rst_n) valid && sos && seen_end |-> since_end >= MIN_GAP);

  // SIDEBAND HELD WITHIN A SECTOR
  a_tag_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_sector |-> tag == sector_tag);

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_sector |-> replay == sector_replay);

  a_late_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_sector |-> late == sector_late);

  c_one_beat_sector :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sos && eos);

  c_gap_exact :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sos && seen_end && since_end == MIN_GAP);

endmodule
