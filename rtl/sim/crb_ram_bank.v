// Behavioral 256 x 256 single-port RAM bank for simulation.
module crb_ram_bank (
    clk,
    bank_ce,
    bank_we,
    bank_addr,
    bank_wdata,
    bank_rdata
);

  `include "crb_defs.vh"

  localparam BANK_ADDR_W = CRB_RAM_ADDR_W - 2;

  input wire clk;
  input wire bank_ce;
  input wire bank_we;
  input wire [BANK_ADDR_W-1:0] bank_addr;
  input wire [CRB_RAM_DATA_W-1:0] bank_wdata;
  output reg [CRB_RAM_DATA_W-1:0] bank_rdata;

  reg [CRB_RAM_DATA_W-1:0] bank_mem[0:CRB_MACRO_WORDS-1];

  always @(posedge clk) begin
    if (bank_ce) begin
      if (bank_we) begin
        bank_mem[bank_addr] <= bank_wdata;
      end else begin
        bank_rdata <= bank_mem[bank_addr];
      end
    end
  end

endmodule
