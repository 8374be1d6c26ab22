// Bound checker of the front-end stream timing, its loop state and the settings of replay beats.
module crb_sfe_sva (
    clk,
    rst_n,
    frc_adc_data,
    frc_rpl_data,
    frc_sb,
    regs_fe_gain,
    regs_fe_offset,
    regs_alt_fe_gain,
    regs_alt_fe_offset,
    regs_fe_agc,
    regs_alt_fe_agc,
    regs_fe_blw,
    regs_alt_fe_blw,
    regs_adapt_start,
    frc_freeze,
    frc_ta_mode,
    fdts_err,
    fdts_ideal,
    fdts_sb,
    sfe_data,
    sfe_sb,
    sfe_gain,
    sfe_blw,
    sfe_gain_acc_q,
    sfe_blw_acc_q
);

  `include "crb_defs.vh"

  localparam GAIN_ACC_W = CRB_FE_GAIN_W + CRB_FE_LOOP_FRAC;
  localparam BLW_ACC_W = CRB_FE_BLW_W + CRB_FE_LOOP_FRAC;
  localparam SUM_W = CRB_RPL_W + 4;
  localparam FREEZE_DELAY = CRB_LMS_ERR_DELAY - 1;  // frc_freeze to the error of its beat

  input logic clk;
  input logic rst_n;
  input logic [CRB_ADC_BUS_W-1:0] frc_adc_data;
  input logic [CRB_RPL_BUS_W-1:0] frc_rpl_data;
  input logic [CRB_SB_W-1:0] frc_sb;
  input logic [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  input logic [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  input logic [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  input logic [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  input logic [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  input logic [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  input logic [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  input logic [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  input logic [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  input logic [CRB_FREEZE_W-1:0] frc_freeze;
  input logic frc_ta_mode;
  input logic [CRB_ERR_BUS_W-1:0] fdts_err;
  input logic [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input logic [CRB_SB_W-1:0] fdts_sb;
  input logic [CRB_FE_BUS_W-1:0] sfe_data;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic [CRB_FE_GAIN_W-1:0] sfe_gain;
  input logic [CRB_FE_BLW_W-1:0] sfe_blw;
  input logic [GAIN_ACC_W-1:0] sfe_gain_acc_q;
  input logic [BLW_ACC_W-1:0] sfe_blw_acc_q;

  // CLOCKS SINCE RESET
  logic [1:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != CRB_SFE_LATENCY[1:0]) begin
      settled_q <= settled_q + 2'd1;
    end
  end

  wire settled = (settled_q == CRB_SFE_LATENCY[1:0]);
  wire valid = sfe_sb[CRB_SB_VALID];
  wire sos = sfe_sb[CRB_SB_SOS];
  wire eos = sfe_sb[CRB_SB_EOS];

  // INPUT BEAT SETTINGS
  wire in_valid = frc_sb[CRB_SB_VALID];
  wire in_sos = in_valid && frc_sb[CRB_SB_SOS];
  wire in_replay = frc_sb[CRB_SB_REPLAY];
  wire [CRB_FE_GAIN_W-1:0] in_gain = in_replay ? regs_alt_fe_gain : regs_fe_gain;
  wire [CRB_FE_OFFSET_W-1:0] in_offset = in_replay ? regs_alt_fe_offset : regs_fe_offset;
  wire in_agc_en = in_replay ? regs_alt_fe_agc[CRB_FE_LOOP_EN] : regs_fe_agc[CRB_FE_LOOP_EN];
  wire in_blw_en = in_replay ? regs_alt_fe_blw[CRB_FE_LOOP_EN] : regs_fe_blw[CRB_FE_LOOP_EN];

  // EXPECTED FAST ESTIMATE
  // Recomputed here from the raw stream: the rounded mean of the two beats
  // before, less the offset, in quarter codes.
  logic signed [SUM_W-1:0] beat_sum;
  logic signed [SUM_W-1:0] beat_sum_q;
  logic signed [SUM_W-1:0] beat_sum_2q;

  always_comb begin
    beat_sum = '0;
    for (int lane = 0; lane < CRB_LANES; lane++) begin
      if (in_replay) begin
        beat_sum += SUM_W'($signed(frc_rpl_data[lane*CRB_RPL_W+:CRB_RPL_W]));
      end else begin
        beat_sum += SUM_W'($signed(frc_adc_data[lane*CRB_ADC_W+:CRB_ADC_W])) * 4;
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_sum_q  <= beat_sum;
    beat_sum_2q <= beat_sum_q;
  end

  wire signed [SUM_W-1:0] mean = (beat_sum_q + beat_sum_2q + SUM_W'(8)) >>> 4;
  wire signed [SUM_W-1:0] ta_diff = mean - SUM_W'($signed(in_offset));
  wire signed [SUM_W-1:0] blw_max = SUM_W'((1 << (CRB_FE_BLW_W - 1)) - 1);
  wire signed [SUM_W-1:0] blw_min = -SUM_W'(1 << (CRB_FE_BLW_W - 1));
  wire [CRB_FE_BLW_W-1:0] ta_expected = (ta_diff > blw_max) ? blw_max[CRB_FE_BLW_W-1:0] :
                                        (ta_diff < blw_min) ? blw_min[CRB_FE_BLW_W-1:0] :
                                        ta_diff[CRB_FE_BLW_W-1:0];

  // UPDATES ALLOWED
  // An error beat may move a loop from the clock three after it, and only
  // while its sector is the last to have entered the front end. Sector
  // starts are counted at the front-end input and at the error stage.
  int in_sector_q;
  int err_sector_q;
  logic [1:0] agc_may_q;
  logic [1:0] blw_may_q;
  wire err_sos = fdts_sb[CRB_SB_VALID] && fdts_sb[CRB_SB_SOS];
  int err_sector;
  assign err_sector = err_sos ? err_sector_q + 1 : err_sector_q;
  wire own = !in_sos && (err_sector == in_sector_q);
  wire err_use = own && fdts_sb[CRB_SB_VALID];
  // Bits 7:5 of the loop registers are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CRB_FE_LOOP_W-1:0] err_agc = fdts_sb[CRB_SB_REPLAY] ? regs_alt_fe_agc : regs_fe_agc;
  wire [CRB_FE_LOOP_W-1:0] err_blw = fdts_sb[CRB_SB_REPLAY] ? regs_alt_fe_blw : regs_fe_blw;
  /* verilator lint_on UNUSEDSIGNAL */
  wire err_agc_en = err_agc[CRB_FE_LOOP_EN];
  wire err_blw_en = err_blw[CRB_FE_LOOP_EN];

  // Symbol of the error beat against ADAPT_START, counted from the
  // sector's first error beat.
  int err_next_q;
  int err_index;
  assign err_index = err_sos ? 0 : err_next_q;
  wire adapt = (err_index * CRB_LANES) >= int'(regs_adapt_start);

  // Freeze of the error beat, taken with the beat one clock after it left
  // the front end.
  logic [CRB_FREEZE_W-1:0] freeze_line_q[FREEZE_DELAY];
  wire [CRB_FREEZE_W-1:0] err_freeze = freeze_line_q[FREEZE_DELAY-1];
  logic [1:0] gain_frozen_q;
  logic [1:0] blw_frozen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q <= 0;
      err_sector_q <= 0;
      agc_may_q <= '0;
      blw_may_q <= '0;
      err_next_q <= 0;
      gain_frozen_q <= '0;
      blw_frozen_q <= '0;
      for (int stage = 0; stage < FREEZE_DELAY; stage++) freeze_line_q[stage] <= '0;
    end else begin
      if (in_sos) in_sector_q <= in_sector_q + 1;
      if (err_sos) err_sector_q <= err_sector_q + 1;
      agc_may_q <= {agc_may_q[0] && !in_sos, err_use && err_agc_en && adapt};
      blw_may_q <= {blw_may_q[0] && !in_sos, err_use && err_blw_en && adapt};
      if (fdts_sb[CRB_SB_VALID]) err_next_q <= err_index + 1;
      freeze_line_q[0] <= frc_freeze;
      for (int stage = 1; stage < FREEZE_DELAY; stage++)
      freeze_line_q[stage] <= freeze_line_q[stage-1];
      gain_frozen_q <= {gain_frozen_q[0], err_freeze[CRB_FREEZE_GAIN]};
      blw_frozen_q  <= {blw_frozen_q[0], err_freeze[CRB_FREEZE_BASELINE]};
    end
  end

  // BEAT TERMS
  // Recomputed from the detector outputs and delayed to the update clock.
  int gain_term;
  int blw_term;
  int gain_term_q[2];
  int blw_term_q [2];

  always_comb begin
    gain_term = 0;
    blw_term  = 0;
    for (int lane = 0; lane < CRB_LANES; lane++) begin
      gain_term += int'($signed(
          fdts_err[lane*CRB_ERR_W+:CRB_ERR_W]
      )) * int'($signed(
          fdts_ideal[lane*CRB_EQ_W+:CRB_EQ_W]
      ));
      blw_term += int'($signed(fdts_err[lane*CRB_ERR_W+:CRB_ERR_W]));
    end
  end

  always_ff @(posedge clk) begin
    gain_term_q[0] <= gain_term;
    gain_term_q[1] <= gain_term_q[0];
    blw_term_q[0]  <= blw_term;
    blw_term_q[1]  <= blw_term_q[0];
  end

  // The step shift of the error beat travels with it to the update clock.
  logic [CRB_FE_STEP_W-1:0] agc_step_q[2];
  logic [CRB_FE_STEP_W-1:0] blw_step_q[2];

  always_ff @(posedge clk) begin
    agc_step_q[0] <= err_agc[CRB_FE_STEP_W-1:0];
    agc_step_q[1] <= agc_step_q[0];
    blw_step_q[0] <= err_blw[CRB_FE_STEP_W-1:0];
    blw_step_q[1] <= blw_step_q[0];
  end

  longint gain_next;
  longint blw_next;
  logic [GAIN_ACC_W-1:0] gain_expected;
  logic [BLW_ACC_W-1:0] blw_expected;

  always_comb begin
    gain_next = longint'(sfe_gain_acc_q) -
        ((longint'(gain_term_q[1]) <<< CRB_FE_AGC_SCALE) >>> agc_step_q[1]);
    if (gain_next < 0) gain_next = 0;
    if (gain_next > (longint'(1) <<< GAIN_ACC_W) - 1) gain_next = (longint'(1) <<< GAIN_ACC_W) - 1;
    gain_expected = gain_next[GAIN_ACC_W-1:0];
    blw_next = longint'($signed(sfe_blw_acc_q)) +
        ((longint'(blw_term_q[1]) <<< CRB_FE_LOOP_FRAC) >>> blw_step_q[1]);
    if (blw_next < -(longint'(1) <<< (BLW_ACC_W - 1)))
      blw_next = -(longint'(1) <<< (BLW_ACC_W - 1));
    if (blw_next > (longint'(1) <<< (BLW_ACC_W - 1)) - 1)
      blw_next = (longint'(1) <<< (BLW_ACC_W - 1)) - 1;
    blw_expected = blw_next[BLW_ACC_W-1:0];
  end

  wire gain_moves = agc_may_q[1] && !in_sos && !gain_frozen_q[1];
  wire blw_moves = blw_may_q[1] && !in_sos && !frc_ta_mode && !blw_frozen_q[1];

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // SIDEBAND DELAY
  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> sfe_sb == $past(
      frc_sb, CRB_SFE_LATENCY
  ));

  // CONTIGUOUS SECTORS
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sos || eos) |-> valid);

  a_valid_run :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eos |=> valid && !sos);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || eos |=> !valid || sos);

  // ZERO BETWEEN SECTORS
  a_zero_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !valid |-> sfe_data == '0);

  // RESTART AT A SECTOR START
  a_gain_restart :
  assert property (@(posedge clk) disable iff (!rst_n) in_sos |=> sfe_gain_acc_q == {$past(
      in_gain
  ), {CRB_FE_LOOP_FRAC{1'b0}}} && sfe_gain == $past(
      in_gain
  ));

  a_blw_restart :
  assert property (@(posedge clk) disable iff (!rst_n) in_sos |=> sfe_blw_acc_q == '0 && sfe_blw == '0);

  // SETTINGS OF THE BEAT, ALTERNATE ON REPLAY
  a_gain_programmed :
  assert property (@(posedge clk) disable iff (!rst_n) !in_agc_en |=> sfe_gain == $past(in_gain));

  a_gain_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && in_replay && !regs_alt_fe_agc[CRB_FE_LOOP_EN] |=> sfe_gain == $past(
      regs_alt_fe_gain
  ));

  a_blw_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !in_blw_en && !frc_ta_mode |=> sfe_blw == '0);

  // THERMAL-ASPERITY MODE
  a_ta_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) settled && frc_ta_mode && !in_sos |=> sfe_blw == $past(
      ta_expected
  ));

  // STATE MOVES ONLY BY A RESTART OR AN ALLOWED UPDATE
  a_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_sos && !agc_may_q[1] |=> $stable(
      sfe_gain_acc_q
  ));

  a_blw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !in_sos && !frc_ta_mode && !blw_may_q[1] |=> $stable(
      sfe_blw_acc_q
  ));

  // FROZEN LOOPS HOLD EXACTLY
  a_gain_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) gain_frozen_q[1] && !in_sos |=> $stable(
      sfe_gain_acc_q
  ));

  a_blw_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
                   blw_frozen_q[1] && !in_sos && !frc_ta_mode |=> $stable(
      sfe_blw_acc_q
  ));

  // EXACT UPDATES
  a_gain_update :
  assert property (@(posedge clk) disable iff (!rst_n) gain_moves |=> sfe_gain_acc_q == $past(
      gain_expected
  ));

  a_blw_update :
  assert property (@(posedge clk) disable iff (!rst_n) blw_moves |=> sfe_blw_acc_q == $past(
      blw_expected
  ));

  // APPLIED GAIN FOLLOWS THE STATE
  a_gain_applied :
  assert property (@(posedge clk) disable iff (!rst_n) in_agc_en && !in_sos |=> sfe_gain == $past(
      sfe_gain_acc_q[GAIN_ACC_W-1:CRB_FE_LOOP_FRAC]
  ));

  /* verilator lint_on SYNCASYNCNET */

endmodule
