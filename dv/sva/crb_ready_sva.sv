// First checked clock and reset release of a block seen at its port.
module crb_ready_sva (
    input  logic clk,
    input  logic rst_n,
    output logic armed,
    output logic block_ready
);

  // RESET RELEASE
  // The block leaves reset on the second rising edge after rst_n rises, so
  // the checker keeps its own two-flop copy of that release.
  logic [1:0] release_sync;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_sync <= 2'b00;
    end else begin
      release_sync <= {release_sync[0], 1'b1};
    end
  end

  // FIRST CLOCK
  // Flops under an asynchronous reset held from time zero only take their
  // reset value at the first clock edge in simulation, so every check starts
  // after it.
  initial armed = 1'b0;

  always @(posedge clk) armed <= 1'b1;

  assign block_ready = armed && release_sync[1];

endmodule
