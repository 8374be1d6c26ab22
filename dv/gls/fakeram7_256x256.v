// Testbench model of the ASAP7 fakeram7_256x256 macro for gate-level runs.
module fakeram7_256x256 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output reg [255:0] rd_out;
  input wire [7:0] addr_in;
  input wire we_in;
  input wire [255:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [255:0] memory[0:255];
  integer word;

  // The platform's own model ORs each write into the old word, so it is not
  // used. This one follows the RTL's behavioral bank: a read loads rd_out,
  // which holds otherwise, and unknown controls spoil the array.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
        for (word = 0; word < 256; word = word + 1) memory[word] <= {256{1'bx}};
        rd_out <= {256{1'bx}};
      end else if (we_in) begin
        memory[addr_in] <= wd_in;
      end else begin
        rd_out <= memory[addr_in];
      end
    end
  end

endmodule
