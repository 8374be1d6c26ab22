// Single-port 1024 x 256 replay buffer RAM built from four banks.
module crb_ram_sp (
    clk,
    ram_ce,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  `include "crb_defs.vh"

  localparam BANK_ADDR_W = CRB_RAM_ADDR_W - 2;
  localparam BANK_SEL_W = 2;

  input wire clk;
  input wire ram_ce;
  input wire ram_we;
  input wire [CRB_RAM_ADDR_W-1:0] ram_addr;
  input wire [CRB_RAM_DATA_W-1:0] ram_wdata;
  output reg [CRB_RAM_DATA_W-1:0] ram_rdata;

  reg ram_ce_half;
  reg ram_we_half;
  reg [CRB_RAM_ADDR_W-1:0] ram_addr_half;
  reg [CRB_RAM_DATA_W-1:0] ram_wdata_half;
  wire [BANK_SEL_W-1:0] ram_bank_sel = ram_addr_half[CRB_RAM_ADDR_W-1-:BANK_SEL_W];
  wire [CRB_RAM_DATA_W-1:0] ram_bank_rdata[0:CRB_RAM_MACROS-1];
  reg [BANK_SEL_W-1:0] ram_bank_sel_s1;

  genvar bank;

  // MACRO INPUTS
  // The request is taken on the falling edge and reaches the macros half a
  // clock after the controller launched it, still inside the same clock.
  // The macros' clock pins sit late on the tree, up to 300 ps after the
  // earliest flop that can launch a request, and no hold buffering of 268
  // inputs covers that. No reset is needed, because ram_ce is low through
  // reset and each falling edge then takes it.
  always @(negedge clk) begin
    ram_ce_half <= ram_ce;
    ram_we_half <= ram_we;
    ram_addr_half <= ram_addr;
    ram_wdata_half <= ram_wdata;
  end

  // BANKS
  generate
    for (bank = 0; bank < CRB_RAM_MACROS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_INDEX = bank;

      crb_ram_bank u_bank (
          .clk(clk),
          .bank_ce(ram_ce_half && (ram_bank_sel == BANK_INDEX)),
          .bank_we(ram_we_half),
          .bank_addr(ram_addr_half[BANK_ADDR_W-1:0]),
          .bank_wdata(ram_wdata_half),
          .bank_rdata(ram_bank_rdata[bank])
      );
    end
  endgenerate

  // READ SELECT
  // The select is written by every read and used only in the clock after
  // one, so it goes without reset like the read data it steers.
  always @(posedge clk) begin
    if (ram_ce_half && !ram_we_half) begin
      ram_bank_sel_s1 <= ram_bank_sel;
    end
  end

  always @(*) begin
    ram_rdata = ram_bank_rdata[ram_bank_sel_s1];
  end

endmodule
