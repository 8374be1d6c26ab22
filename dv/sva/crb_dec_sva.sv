// Decoder stream framing at the block's port.
module crb_dec_sva (
    input logic clk,
    input logic rst_n,
    input logic [7:0] dec_nrz,
    input logic [7:0] dec_erasure,
    input logic dec_valid,
    input logic dec_first,
    input logic dec_last,
    input logic dec_replay,
    input logic dec_abort,
    input logic [7:0] dec_tag
);

  // RESET RELEASE
  logic armed;
  logic block_ready;

  crb_ready_sva u_ready (
      .clk(clk),
      .rst_n(rst_n),
      .armed(armed),
      .block_ready(block_ready)
  );

  // SECTOR TRACKING
  logic in_sector;  // a first beat was seen and its last beat has not come
  logic sector_replay;
  logic [7:0] sector_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector <= 1'b0;
      sector_replay <= 1'b0;
      sector_tag <= '0;
    end else if (dec_valid) begin
      in_sector <= !dec_last;
      if (dec_first) begin
        sector_replay <= dec_replay;
        sector_tag <= dec_tag;
      end
    end
  end

  // FRAMING
  a_contiguous :
  assert property (@(posedge clk) disable iff (!block_ready) in_sector |-> dec_valid);

  a_first_opens :
  assert property (@(posedge clk) disable iff (!block_ready) dec_valid && !in_sector |-> dec_first);

  a_no_first_inside :
  assert property (@(posedge clk) disable iff (!block_ready) in_sector |-> !dec_first);

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!block_ready) dec_first || dec_last |-> dec_valid);

  a_abort_with_last :
  assert property (@(posedge clk) disable iff (!block_ready) dec_abort |-> dec_last);

  // SIDEBAND HELD WITHIN A SECTOR
  a_tag_stable :
  assert property (@(posedge clk) disable iff (!block_ready)
                   in_sector && dec_valid |-> dec_tag == sector_tag);

  a_replay_stable :
  assert property (@(posedge clk) disable iff (!block_ready)
                   in_sector && dec_valid |-> dec_replay == sector_replay);

  // IN RESET
  a_zero_in_reset :
  assert property (@(posedge clk) armed && !block_ready |-> {dec_nrz, dec_erasure, dec_valid, dec_first,
                   dec_last, dec_replay, dec_abort, dec_tag} == '0);

  c_one_beat_sector :
  cover property (@(posedge clk) disable iff (!block_ready) dec_valid && dec_first && dec_last);

  c_abort :
  cover property (@(posedge clk) disable iff (!block_ready) dec_abort);

endmodule
