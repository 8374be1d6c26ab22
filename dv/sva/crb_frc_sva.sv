// Sector sequencer checks for crb_frc_seq.
module crb_frc_sva (
    input logic clk,
    input logic rst_n,
    input logic [47:0] adc_data,
    input logic read_gate,
    input logic sync_done,
    input logic [47:0] frc_adc_data,
    input logic [13:0] frc_sb,
    input logic frc_drained,
    input logic frc_late_event,
    input logic frc_in_sector,
    input logic [7:0] frc_next_tag,
    input logic frc_start,
    input logic [6:0] frc_flight_cnt
);

  `include "crb_defs.vh"

  logic valid;
  logic sos;
  logic eos;
  logic [CRB_TAG_W-1:0] tag;

  assign valid = frc_sb[CRB_SB_VALID];
  assign sos   = frc_sb[CRB_SB_SOS];
  assign eos   = frc_sb[CRB_SB_EOS];
  assign tag   = frc_sb[CRB_SB_TAG_LSB+:CRB_TAG_W];

  // Two clocks of history are needed before the past values mean anything
  logic [1:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (warm != 2'b11) begin
      warm <= warm + 2'b01;
    end
  end

  // ENTERING BEAT
  a_beat_two_clocks_behind :
  assert property (@(posedge clk) disable iff (!rst_n) valid && warm == 2'b11 |-> frc_adc_data == $past(
      adc_data, 2
  ));

  a_gate_high_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n) valid && warm == 2'b11 |-> $past(
      read_gate, 2
  ));

  a_end_sees_gate_low :
  assert property (@(posedge clk) disable iff (!rst_n) valid && eos |-> !$past(read_gate));

  a_no_end_while_gate_high :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eos |-> $past(read_gate));

  a_live_only :
  assert property (@(posedge clk) disable iff (!rst_n) !frc_sb[CRB_SB_REPLAY] && !frc_sb[CRB_SB_FAULT]);

  a_in_sector_leads_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frc_in_sector |=> valid);

  // LATE START AND TAGS
  a_late_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) valid && sos && frc_sb[CRB_SB_LATE] |-> $past(
      frc_late_event
  ));

  a_tag_from_counter :
  assert property (@(posedge clk) disable iff (!rst_n) valid && sos && warm == 2'b11 |-> tag == $past(
      frc_next_tag, 2
  ));

  a_counter_steps_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) frc_start |=> frc_next_tag != $past(
      frc_next_tag
  ));

  // DRAINED
  a_drained_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frc_drained |-> !valid && !frc_in_sector);

  a_done_has_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> frc_flight_cnt != '0);

  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) frc_start && !sync_done |-> frc_flight_cnt != '1);

  c_late_start :
  cover property (@(posedge clk) disable iff (!rst_n) valid && sos && frc_sb[CRB_SB_LATE]);

  c_late_no_sector :
  cover property (@(posedge clk) disable iff (!rst_n) frc_late_event && !read_gate);

endmodule
