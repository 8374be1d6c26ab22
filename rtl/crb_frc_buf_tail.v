// Capture tail that goes on writing the beats that follow a captured sector.
module crb_frc_buf_tail #(
    parameter IDX_W  = 13,
    parameter TAIL_W = 5  // narrower than IDX_W
) (
    clk,
    rst_n,
    regs_capt_tail,
    cap_beat,
    cap_last,
    cap_room,
    cap_stop,
    cap_done,
    tail_on,
    tail_beats,
    str_beat,
    str_last,
    str_kill
);

  localparam [TAIL_W-1:0] TAIL_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [TAIL_W-1:0] regs_capt_tail;
  input wire cap_beat;  // the capture takes a sector beat
  input wire cap_last;  // that beat is the sector's last
  input wire [IDX_W-1:0] cap_room;  // buffer beats left after that beat
  input wire cap_stop;  // the capture is discarded or overflows
  input wire cap_done;  // the capture has taken its last sector beat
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

  // TAIL COUNT
  // A capture discarded while it waits takes its own tail with it. A capture
  // that starts inside the tail of the sector before shares the beats, so a
  // discard of that capture leaves the tail running.
  reg [TAIL_W-1:0] tail_left;

  wire tail_cut = cap_stop && cap_done;
  wire tail_beat = tail_on && !tail_cut;
  wire [TAIL_W-1:0] tail_grant = tail_short ? cap_room[TAIL_W-1:0] : regs_capt_tail;
  wire [TAIL_W-1:0] tail_left_next = cap_last ? tail_grant : tail_beat ? tail_left - TAIL_ONE : {TAIL_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_left <= {TAIL_W{1'b0}};
    end else begin
      tail_left <= tail_left_next;
    end
  end

  assign tail_on = (tail_left != {TAIL_W{1'b0}});

  // WRITE STREAM
  assign str_beat = cap_beat || tail_beat;
  assign str_last = str_beat && !(cap_beat && !cap_last) && (tail_left_next == {TAIL_W{1'b0}});
  assign str_kill = cap_stop && !(tail_on && !cap_done);

endmodule
