// Bound checkers of the replay interpolator: raw order, slips, de-rotation, output stream and held passes.
module crb_itp_sva #(
    parameter int RAW_W = 48,
    parameter int OUT_W = 64,
    parameter int BEAT_W = 13,
    parameter int PHASE_W = 7,
    parameter int ADVANCE_W = 2,
    parameter int LEVEL_W = 5,
    parameter int OFFSET_W = 3,
    parameter int LIVE_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic frc_raw_valid,
    input logic [RAW_W-1:0] frc_raw_data,
    input logic [BEAT_W-1:0] frc_raw_beat,
    input logic frc_raw_last,
    input logic [BEAT_W-1:0] frc_sect_beats,
    input logic frc_pass_start,
    input logic frc_pass_abort,
    input logic frc_pass_retimed,
    input logic [PHASE_W-1:0] tr_itp_phase,
    input logic itp_raw_ready,
    input logic itp_valid,
    input logic itp_sos,
    input logic itp_eos,
    input logic [OUT_W-1:0] itp_data,
    input logic itp_retimed,
    input logic itp_go,
    input logic itp_first,
    input logic itp_last_seen,
    input logic [ADVANCE_W-1:0] itp_advance,
    input logic [LEVEL_W-1:0] itp_level,
    input logic [OFFSET_W-1:0] itp_offset,
    input logic [OFFSET_W-1:0] itp_offset_next,
    input logic itp_slip_up,
    input logic itp_slip_down,
    input logic [PHASE_W-1:0] itp_phase,
    input logic [LIVE_W-1:0] itp_target,
    input logic [LIVE_W-1:0] itp_derot
);

  `include "crb_defs.vh"

  localparam int DEPTH = 16;
  localparam int HISTORY = 64;  // raw beats kept for the held-pass check
  localparam int HELD_OFFSET = 5;  // lane 0 of a held beat on tap 3

  // PASS TRACKING
  logic in_pass;  // from start to abort, or to the beat with itp_eos
  logic aborted;  // an abort came and no pass has started since
  logic retimed;
  int unsigned taken;
  int unsigned emitted;
  logic [CRB_ADC_BUS_W-1:0] history[HISTORY];
  wire take = frc_raw_valid && itp_raw_ready && !frc_pass_start && !frc_pass_abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass <= 1'b0;
      aborted <= 1'b0;
      retimed <= 1'b0;
      taken <= 0;
      emitted <= 0;
    end else if (frc_pass_start) begin
      in_pass <= 1'b1;
      aborted <= 1'b0;
      retimed <= frc_pass_retimed;
      taken <= 0;
      emitted <= 0;
    end else if (frc_pass_abort) begin
      in_pass <= 1'b0;
      aborted <= 1'b1;
    end else begin
      if (take) taken <= taken + 1;
      if (itp_valid) emitted <= emitted + 1;
      if (itp_valid && itp_eos) in_pass <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) history[taken%HISTORY] <= frc_raw_data;
  end

  // RAW STREAM
  a_raw_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> frc_raw_beat == taken[CRB_BEAT_IDX_W-1:0]);

  a_ready_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_raw_ready |-> in_pass);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(itp_level) <= DEPTH);

  a_last_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && frc_raw_last |=> itp_last_seen && !itp_raw_ready);

  a_no_take_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_last_seen |-> !itp_raw_ready);

  // Every beat the window needs must have been taken, unless the capture has ended.
  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && !itp_last_seen |-> int'(itp_advance) <= int'(itp_level));

  // Net forward slip D[m] of the pass, in samples, against the headroom that
  // the raw buffer keeps for it. a_no_underrun flags the overrun itself.
  localparam int SLIP_HEADROOM = 90;

  int slip_net;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_net <= 0;
    end else if (frc_pass_start) begin
      slip_net <= 0;
    end else if (itp_go) begin
      slip_net <= slip_net + int'(itp_slip_up) - int'(itp_slip_down);
    end
  end

  a_slip_headroom :
  assert property (@(posedge clk) disable iff (!rst_n) slip_net <= SLIP_HEADROOM);

  // SLIPS
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && itp_retimed && !itp_first |->
      (7'(tr_itp_phase - $past(tr_itp_phase)) < 7'd32) || (7'($past(tr_itp_phase) - tr_itp_phase) < 7'd32));

  a_one_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go |-> !(itp_slip_up && itp_slip_down));

  // Samples consumed from one beat to the next, as 8 x advance + offset change.
  a_seven_to_nine :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && !itp_first |->
      ((8 * int'(itp_advance) + int'(itp_offset_next) - int'(itp_offset)) inside {7, 8, 9}));

  a_held_no_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && !itp_retimed |-> !itp_slip_up && !itp_slip_down && int'(itp_offset_next) == HELD_OFFSET);

  // DE-ROTATION
  localparam int SLEW = CRB_DEROT_SLEW;

  function automatic int signed wrapped(input logic [LIVE_W-1:0] difference);
    return int'($signed(difference));
  endfunction

  function automatic logic within_slew(input int signed move);
    return move >= -SLEW && move <= SLEW;
  endfunction

  a_derot_slew :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go |=> within_slew(wrapped(itp_derot - $past(itp_derot))));

  a_derot_moves_with_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      !itp_go && !frc_pass_start && !frc_pass_abort |=> $stable(itp_derot));

  // A target within the slew is reached, and a farther one is approached at the full slew.
  a_derot_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && itp_retimed |=>
      within_slew(wrapped($past(itp_target) - $past(itp_derot))) ? itp_derot == $past(itp_target) :
      wrapped(itp_derot - $past(itp_derot)) == ((wrapped($past(itp_target) - $past(itp_derot)) > 0) ? SLEW : -SLEW));

  a_derot_first_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && itp_first |-> itp_derot == '0 ##1 itp_derot == '0);

  a_held_no_derot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !itp_retimed |-> itp_derot == '0 && (!itp_go || itp_phase == '0));

  a_retimed_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_go && itp_retimed |-> itp_phase == PHASE_W'(tr_itp_phase - itp_derot[PHASE_W-1:0]));

  // OUTPUT STREAM
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && !itp_eos && !frc_pass_abort && !frc_pass_start |=> itp_valid);

  a_sos_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid |-> itp_sos == (emitted == 0));

  a_eos_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && itp_eos |=> !itp_valid);

  a_valid_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid |-> in_pass);

  a_quiet_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      aborted |-> !itp_valid && !itp_raw_ready);

  // HELD PASS
  // Output beat m of a held pass is raw beat m times four, lane for lane.
  function automatic logic [CRB_RPL_BUS_W-1:0] quarter_codes(input logic [CRB_ADC_BUS_W-1:0] codes);
    for (int lane = 0; lane < CRB_LANES; lane++) begin
      quarter_codes[lane*CRB_RPL_W+:CRB_RPL_W] = {codes[lane*CRB_ADC_W+:CRB_ADC_W], 2'b00};
    end
  endfunction

  a_held_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && !retimed && emitted < taken |-> itp_data == quarter_codes(history[emitted%HISTORY]));

  a_held_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && !retimed && itp_eos |-> emitted + 1 == taken);

  // RETIMED LENGTH
  // A retimed pass has the sector's beats, fewer only when it runs out of raw beats.
  a_retimed_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && retimed && !frc_pass_start && !frc_pass_abort |-> emitted < int'(frc_sect_beats));

  a_retimed_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      itp_valid && retimed && !frc_pass_start && !frc_pass_abort && emitted + 1 == int'(frc_sect_beats) |->
      itp_eos);

endmodule
