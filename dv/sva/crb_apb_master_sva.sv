// APB4 protocol rules at the block's port, seen from the master.
module crb_apb_master_sva (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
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

  // PHASES
  logic setup;
  logic access;
  logic waiting;

  assign setup   = psel && !penable;
  assign access  = psel && penable;
  assign waiting = access && !pready;

  // MASTER SEQUENCING
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!block_ready) penable |-> psel);

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!block_ready) setup |=> access);

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!block_ready) access |-> $past(
      setup
  ) || $past(
      waiting
  ));

  a_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!block_ready) setup || waiting |=> access && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // SLAVE RESPONSE
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!block_ready) pslverr |-> pready && access);

  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!block_ready) access && pwrite |-> pready);

  a_read_one_wait :
  assert property (@(posedge clk) disable iff (!block_ready) access && !pwrite && $past(
      setup
  ) |-> !pready);

  a_read_done_after_wait :
  assert property (@(posedge clk) disable iff (!block_ready) access && !pwrite && $past(
      waiting
  ) |-> pready);

  // IN RESET
  a_idle_in_reset :
  assert property (@(posedge clk) armed && !block_ready |-> !pready && !pslverr && prdata == '0);

  c_read_error :
  cover property (@(posedge clk) disable iff (!block_ready) access && !pwrite && pslverr);

  c_write_error :
  cover property (@(posedge clk) disable iff (!block_ready) access && pwrite && pslverr);

  c_first_clock_setup :
  cover property (@(posedge clk) block_ready && !$past(block_ready) && setup);

endmodule
