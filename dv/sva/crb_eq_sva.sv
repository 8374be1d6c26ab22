// Bound checker of the equalizer stream timing, its fault merge and the coefficient updates.
module crb_eq_sva (
    clk,
    rst_n,
    sfe_data,
    sfe_sb,
    frc_beat_fault,
    regs_eq_coef,
    regs_eq_reload,
    regs_eq_lms,
    regs_alt_eq_lms,
    regs_eq_adapt_mask,
    regs_alt_eq_adapt_mask,
    regs_adapt_start,
    frc_freeze,
    fdts_err,
    fdts_sb,
    eq_sb,
    eq_coef,
    eq_acc_q
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam COEF_BUS_W = CRB_FIR_TAPS * CRB_FIR_COEF_W;
  localparam ACC_W = CRB_FIR_COEF_W + CRB_EQ_LMS_FRAC;
  localparam DEPTH = CRB_LMS_ERR_DELAY + 2;  // beats back to the oldest sample used
  localparam FREEZE_DELAY = CRB_LMS_ERR_DELAY - 1;  // frc_freeze to the error of its beat
  localparam [CRB_FIR_TAPS*ACC_W-1:0] RESET_ACC =
      {{(CRB_FIR_TAPS * ACC_W - CRB_FIR_COEF_W) {1'b0}}, CRB_DEF_EQ_MAIN} <<
      (CRB_DEF_EQ_MAIN_TAP * ACC_W + CRB_EQ_LMS_FRAC);

  input logic clk;
  input logic rst_n;
  input logic [CRB_FE_BUS_W-1:0] sfe_data;
  input logic [CRB_SB_W-1:0] sfe_sb;
  input logic frc_beat_fault;
  input logic [COEF_BUS_W-1:0] regs_eq_coef;
  input logic regs_eq_reload;
  input logic [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  input logic [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  input logic [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  input logic [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  input logic [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  input logic [CRB_FREEZE_W-1:0] frc_freeze;
  input logic [CRB_ERR_BUS_W-1:0] fdts_err;
  input logic [CRB_SB_W-1:0] fdts_sb;
  input logic [CRB_SB_W-1:0] eq_sb;
  input logic [COEF_BUS_W-1:0] eq_coef;
  input logic [CRB_FIR_TAPS*ACC_W-1:0] eq_acc_q;

  // CLOCKS SINCE RESET
  logic [2:0] settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= '0;
    end else if (settled_q != CRB_EQ_LATENCY[2:0]) begin
      settled_q <= settled_q + 3'd1;
    end
  end

  wire settled = (settled_q == CRB_EQ_LATENCY[2:0]);
  wire valid = eq_sb[CRB_SB_VALID];
  wire sos = eq_sb[CRB_SB_SOS];
  wire eos = eq_sb[CRB_SB_EOS];
  wire [CRB_SB_W-1:0] entering = sfe_sb | ({{(CRB_SB_W - 1) {1'b0}}, frc_beat_fault} << CRB_SB_FAULT);

  // SECTOR START SETTINGS
  // A committed table is owed to the next sector start from the clock the
  // register block reports it.
  logic reload_owed_q;
  wire in_sos = sfe_sb[CRB_SB_VALID] && sfe_sb[CRB_SB_SOS];
  wire [CRB_EQ_LMS_W-1:0] in_lms = sfe_sb[CRB_SB_REPLAY] ? regs_alt_eq_lms : regs_eq_lms;
  wire reload_owed = reload_owed_q || regs_eq_reload;
  wire in_from_table = in_sos && (reload_owed || !in_lms[CRB_EQ_LMS_SOURCE]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reload_owed_q <= 1'b0;
    else if (in_sos) reload_owed_q <= 1'b0;
    else if (regs_eq_reload) reload_owed_q <= 1'b1;
  end

  // UPDATES ALLOWED
  // The error beat's own settings decide, alternate ones on a replay beat,
  // and only while its sector is the last to have entered the equalizer.
  // Sector starts are counted at the equalizer input and at the error stage.
  int in_sector_q;
  int err_sector_q;
  logic may_q;
  logic [CRB_FIR_TAPS-1:0] mask_q;
  logic [CRB_EQ_LMS_STEP_W-1:0] step_q;
  wire err_sos = fdts_sb[CRB_SB_VALID] && fdts_sb[CRB_SB_SOS];
  int err_sector;
  assign err_sector = err_sos ? err_sector_q + 1 : err_sector_q;
  wire own = !in_sos && (err_sector == in_sector_q);
  wire [CRB_EQ_LMS_W-1:0] err_lms = fdts_sb[CRB_SB_REPLAY] ? regs_alt_eq_lms : regs_eq_lms;
  wire [CRB_FIR_TAPS-1:0] err_mask = fdts_sb[CRB_SB_REPLAY] ? regs_alt_eq_adapt_mask : regs_eq_adapt_mask;

  // Symbol of the error beat against ADAPT_START, counted from the
  // sector's first error beat.
  int err_next_q;
  int err_index;
  assign err_index = err_sos ? 0 : err_next_q;
  wire adapt = (err_index * CRB_LANES) >= int'(regs_adapt_start);

  // Freeze of the error beat, taken with the beat one clock after it
  // entered the equalizer.
  logic freeze_line_q[FREEZE_DELAY];
  logic frozen_q;
  logic first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_q <= 0;
      err_sector_q <= 0;
      may_q <= 1'b0;
      mask_q <= '0;
      step_q <= '0;
      err_next_q <= 0;
      frozen_q <= 1'b0;
      first_q <= 1'b1;
      for (int stage = 0; stage < FREEZE_DELAY; stage++) freeze_line_q[stage] <= 1'b0;
    end else begin
      if (in_sos) in_sector_q <= in_sector_q + 1;
      if (err_sos) err_sector_q <= err_sector_q + 1;
      may_q  <= own && fdts_sb[CRB_SB_VALID] && err_lms[CRB_EQ_LMS_EN] && adapt;
      mask_q <= err_mask;
      step_q <= err_lms[CRB_EQ_LMS_STEP_W-1:0];
      if (fdts_sb[CRB_SB_VALID]) err_next_q <= err_index + 1;
      freeze_line_q[0] <= frc_freeze[CRB_FREEZE_LMS];
      for (int stage = 1; stage < FREEZE_DELAY; stage++)
      freeze_line_q[stage] <= freeze_line_q[stage-1];
      frozen_q <= freeze_line_q[FREEZE_DELAY-1];
      first_q  <= 1'b0;
    end
  end

  // EXPECTED UPDATE
  // The checker keeps its own copy of the equalizer input. In the clock an
  // error beat leaves the detector, that beat entered the equalizer
  // CRB_LMS_ERR_DELAY clocks before, so it sits at history_q[DELAY - 1].
  localparam DELAY = CRB_LMS_ERR_DELAY;

  logic signed [CRB_FE_W-1:0] history_q[DEPTH][CRB_LANES];
  longint gradient[CRB_FIR_TAPS];
  longint gradient_q[CRB_FIR_TAPS];

  function automatic longint sample (input int offset);  // offset from lane 0 of the error beat
    int back;
    back = (offset >= 0) ? 0 : (7 - offset) / CRB_LANES;
    return longint'(history_q[DELAY-1+back][offset+CRB_LANES*back]);
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < CRB_LANES; lane++) begin
      history_q[0][lane] <= $signed(sfe_data[lane*CRB_FE_W+:CRB_FE_W]);
    end
    for (int beat = 1; beat < DEPTH; beat++) begin
      history_q[beat] <= history_q[beat-1];
    end
    gradient_q <= gradient;
  end

  always_comb begin
    for (int tap = 0; tap < CRB_FIR_TAPS; tap++) begin
      gradient[tap] = 0;
      for (int lane = 0; lane < CRB_LANES; lane++) begin
        if ($signed(fdts_err[lane*CRB_ERR_W+:CRB_ERR_W]) > 0) begin
          gradient[tap] += sample (lane - tap);
        end else if ($signed(fdts_err[lane*CRB_ERR_W+:CRB_ERR_W]) < 0) begin
          gradient[tap] -= sample (lane - tap);
        end
      end
    end
  end

  wire updating = may_q && !in_sos && !frozen_q;
  logic [CRB_FIR_TAPS*ACC_W-1:0] expected_bus;

  function automatic logic [ACC_W-1:0] expected(input logic [ACC_W-1:0] acc, input longint grad,
                                                input logic [CRB_EQ_LMS_STEP_W-1:0] step);
    longint next;
    longint limit;
    limit = longint'(1) <<< (ACC_W - 1);
    next  = longint'($signed(acc)) - (grad <<< (CRB_EQ_LMS_SCALE - int'(step)));
    if (next > limit - 1) next = limit - 1;
    if (next < -limit) next = -limit;
    return next[ACC_W-1:0];
  endfunction

  always_comb begin
    for (int tap = 0; tap < CRB_FIR_TAPS; tap++) begin
      expected_bus[tap*ACC_W+:ACC_W] =
          expected(eq_acc_q[tap*ACC_W+:ACC_W], gradient_q[tap], step_q);
    end
  end

  // Every assertion is disabled by the asynchronous reset, which the lint
  // takes for a synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // SIDEBAND DELAY WITH THE BEAT FAULT
  a_sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> eq_sb == $past(
      entering, CRB_EQ_LATENCY
  ));

  // CONTIGUOUS SECTORS
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (sos || eos) |-> valid);

  a_valid_run :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !eos |=> valid && !sos);

  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || eos |=> !valid || sos);

  // TABLE LOAD AT A SECTOR START
  a_table_load :
  assert property (@(posedge clk) disable iff (!rst_n) in_from_table |=> eq_coef == $past(
      regs_eq_coef
  ));

  a_keep_adapted :
  assert property (@(posedge clk) disable iff (!rst_n) in_sos && !in_from_table |=> $stable(
      eq_acc_q
  ));

  // COEFFICIENTS MOVE ONLY BY AN ALLOWED UPDATE
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !in_sos && !may_q |=> $stable(eq_acc_q));

  a_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_q && !in_sos |=> $stable(eq_acc_q));

  // RESET TABLE
  a_reset_table :
  assert property (@(posedge clk) disable iff (!rst_n) first_q |-> eq_acc_q == RESET_ACC);

  // COMMITTED TABLE OVER THE ADAPTED VALUES
  c_reload_over_last :
  cover property (@(posedge clk) disable iff (!rst_n)
                  in_sos && reload_owed && in_lms[CRB_EQ_LMS_SOURCE]);

  c_keep_after_reload :
  cover property (@(posedge clk) disable iff (!rst_n)
                  in_sos && !reload_owed && in_lms[CRB_EQ_LMS_SOURCE] && !first_q);

  /* verilator lint_on SYNCASYNCNET */

  // MASKED TAPS HOLD
  for (genvar tap = 0; tap < CRB_FIR_TAPS; tap++) begin : g_tap
    /* verilator lint_off SYNCASYNCNET */
    a_masked :
    assert property (@(posedge clk) disable iff (!rst_n) !in_sos && !mask_q[tap] |=> $stable(
        eq_acc_q[tap*ACC_W+:ACC_W]
    ));

    a_update :
    assert property (@(posedge clk) disable iff (!rst_n)
                     updating && mask_q[tap] |=> eq_acc_q[tap*ACC_W+:ACC_W] == $past(
        expected_bus[tap*ACC_W+:ACC_W]
    ));
    /* verilator lint_on SYNCASYNCNET */
  end

endmodule
