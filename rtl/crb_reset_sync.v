// Reset synchronizer with asynchronous assertion and two-flop release.
module crb_reset_sync (
    clk,
    rst_n,
    rst_sync_n
);

  `include "crb_defs.vh"

  input wire clk;
  input wire rst_n;
  output wire rst_sync_n;

  reg rst_meta;
  reg rst_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta <= 1'b0;
      rst_hold <= 1'b0;
    end else begin
      rst_meta <= 1'b1;
      rst_hold <= rst_meta;
    end
  end

  assign rst_sync_n = rst_hold;

endmodule
