// Reset assertion and release at the block's reset synchronizer.
module crb_reset_sva (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // ASSERTION
  a_assert_async :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n);

  // RELEASE ON THE SECOND EDGE
  // rst_n is sampled high for the first time in the edge after it rises, so
  // the block is still in reset at that edge and the next one.
  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(rst_n) |-> !rst_sync_n ##1 !rst_sync_n ##1 rst_sync_n);

endmodule
