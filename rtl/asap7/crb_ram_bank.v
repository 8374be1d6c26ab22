// ASAP7 256 x 256 single-port RAM bank on the fakeram7_256x256 macro.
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
  output wire [CRB_RAM_DATA_W-1:0] bank_rdata;

  // The macro has no write mask, so every write covers the whole word
  fakeram7_256x256 u_macro (
      .clk(clk),
      .ce_in(bank_ce),
      .we_in(bank_we),
      .addr_in(bank_addr),
      .wd_in(bank_wdata),
      .rd_out(bank_rdata)
  );

endmodule
