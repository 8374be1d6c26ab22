// APB4 slave and commit checks for crb_regs.
module crb_regs_sva #(
    parameter int ACTIVE_W = 1
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    prdata,
    pready,
    pslverr,
    irq,
    regs_cmd_valid,
    regs_commit_pending,
    regs_eq_reload,
    regs_alt_tr_mode,
    frc_drained,
    frc_replaying,
    regs_active
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam int WORD_LSB = $clog2(CRB_APB_STRB_W);

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  // Only the word address, COMMIT bit and byte 0 strobe matter here
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [CRB_APB_ADDR_W-1:0] paddr;
  input logic [CRB_APB_DATA_W-1:0] pwdata;
  input logic [CRB_APB_STRB_W-1:0] pstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [CRB_APB_DATA_W-1:0] prdata;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic regs_cmd_valid;
  input logic regs_commit_pending;
  input logic regs_eq_reload;
  input logic [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  input logic frc_drained;
  input logic frc_replaying;
  input logic [ACTIVE_W-1:0] regs_active;  // every active setting, concatenated

  wire [CRB_APB_ADDR_W-1:0] word_addr = {paddr[CRB_APB_ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
  wire commit_bit = pwdata[0];
  wire byte0_strobe = pstrb[0];

  // TRANSFER TRACKING
  // Wait states are counted only for transfers whose setup phase was seen
  // out of reset.
  logic setup_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_q <= 1'b0;
    else setup_q <= psel && !penable;
  end

  wire access = psel && penable;
  wire write_done = access && pwrite && pready && !pslverr;
  wire commit_write = write_done && (word_addr == CRB_REG_COMMIT) && byte0_strobe && commit_bit;
  wire cmd_write = write_done && (word_addr == CRB_REG_BUF_CMD) && byte0_strobe;
  wire commit_ready = regs_commit_pending && frc_drained && !frc_replaying;
  wire coef_write = write_done && (word_addr >= CRB_REG_EQ_COEF0) &&
      (word_addr < CRB_REG_EQ_COEF0 + CRB_APB_STRB_W * CRB_FIR_TAPS);

  // Coefficient words written since the last commit. A write in the clock
  // of a commit counts for the next one.
  logic coef_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_written_q <= 1'b0;
    else if (coef_write) coef_written_q <= 1'b1;
    else if (commit_ready) coef_written_q <= 1'b0;
  end

  // The assertions are disabled by rst_n, which the lint takes for a
  // synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  // APB4 RESPONSE
  // The response in reset is checked at the block's port by the APB master
  // checker, which also covers the clocks until the synchronized release.
  ap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pready, pslverr, prdata, irq}));

  ap_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);

  ap_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  ap_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup_q && access && pwrite |-> pready);

  ap_read_first_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup_q && access && !pwrite |-> !pready);

  ap_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) setup_q && access && !pwrite |=> pready);

  ap_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !(pready && !pwrite) |-> prdata == '0);

  ap_rdata_error_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // BUFFER COMMAND
  ap_cmd_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) regs_cmd_valid |-> $past(cmd_write));

  ap_cmd_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_write |=> regs_cmd_valid);

  // COMMIT
  ap_active_only_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      regs_active
  ) |-> $past(
      commit_ready
  ));

  ap_pending_clears_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ready && !commit_write |=> !regs_commit_pending);

  ap_pending_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_pending && !commit_ready |=> regs_commit_pending);

  ap_pending_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) commit_write |=> regs_commit_pending);

  ap_pending_only_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_commit_pending && !commit_write |=> !regs_commit_pending);

  // TABLE RELOAD
  ap_reload_after_written_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ready && coef_written_q |=> regs_eq_reload);

  ap_reload_only_after_written_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_eq_reload |-> $past(commit_ready && coef_written_q));

  // REPLAY TIMING MODE
  // Code 3 is never stored, so the sequencer sees only held, retimed or
  // automatic.
  ap_tr_mode_defined :
  assert property (@(posedge clk) disable iff (!rst_n) regs_alt_tr_mode != {CRB_TR_MODE_W{1'b1}});

  // COVER
  cp_commit_applied :
  cover property (@(posedge clk) disable iff (!rst_n) commit_ready);

  cp_commit_during_apply :
  cover property (@(posedge clk) disable iff (!rst_n) commit_ready && commit_write);

  cp_commit_without_table :
  cover property (@(posedge clk) disable iff (!rst_n) commit_ready && !coef_written_q);

  cp_commit_held_off :
  cover property (@(posedge clk) disable iff (!rst_n) regs_commit_pending && frc_replaying);

  /* verilator lint_on SYNCASYNCNET */

endmodule
