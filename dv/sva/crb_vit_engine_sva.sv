// Engine hand-over checks of the Viterbi detector.
module crb_vit_engine_sva (
    input logic clk,
    input logic rst_n,
    input logic vit_start,
    input logic vit_wr_active,
    input logic vit_rd_active,
    input logic vit_rd_last,
    input logic vit_abort
);

  // A window is never given to an engine that is still taking samples or
  // has steps left to read. The final read may share the clock with the start.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_start |-> !vit_wr_active && (!vit_rd_active || vit_rd_last));

  // tight hand-over and a window dropped in its warm-up
  c_start_on_last :
  cover property (@(posedge clk) disable iff (!rst_n) vit_start && vit_rd_active && vit_rd_last);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) vit_abort);

endmodule
