// Bound checker of the per-sector lock queue of the sector status.
module crb_regs_lock_sva #(
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic regs_lock_take_q,
    input logic sync_done,
    input logic tr_lock,
    input logic regs_sect_locked
);

  // OCCUPANCY
  int   waiting;
  logic last_taken;  // lock state of the newest entry

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 0;
      last_taken <= 1'b0;
    end else begin
      waiting <= waiting + int'(regs_lock_take_q) - int'(sync_done);
      if (regs_lock_take_q) last_taken <= tr_lock;
    end
  end

  // The assertions are disabled by rst_n, which the lint takes for a
  // synchronous use of that reset.
  /* verilator lint_off SYNCASYNCNET */

  a_post_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> waiting > 0);

  a_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) regs_lock_take_q |-> waiting < DEPTH);

  // With one sector held the head is the entry just taken.
  a_single_entry_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sync_done && waiting == 1 |-> regs_sect_locked == last_taken);

  c_locked_posted :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done && regs_sect_locked);

  c_two_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) sync_done && waiting >= 2);

  /* verilator lint_on SYNCASYNCNET */

endmodule
