// APB4 master for the testbench.
module crb_apb_driver (
    input logic clk,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0] pstrb,
    output logic [2:0] pprot,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);

  localparam int READY_LIMIT = 16;

  int unsigned errors;
  int unsigned transfers;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    errors = 0;
    transfers = 0;
  end

  // TRANSFER
  // Signals change on the falling edge and the response is sampled there,
  // so the block sees them settled at its rising edge. The cycles spent in
  // the access phase are returned for the wait-state checks.
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                          output int waits);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'($urandom());
    pstrb = write ? strb : 4'b0000;
    pprot = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready && waits < READY_LIMIT) begin
      @(negedge clk);
      waits++;
    end
    rdata = prdata;
    error = pslverr;
    if (!pready) begin
      $display("[%0t] APB: no pready at 0x%03h", $time, addr);
      errors++;
    end
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    transfers++;
  endtask

  // WRITE AND READ
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input logic expect_error);
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] rdata;  // a write returns no data
    /* verilator lint_on UNUSEDSIGNAL */
    logic error;
    int waits;
    transfer(1'b1, addr, data, strb, rdata, error, waits);
    if (error !== expect_error) begin
      $display("[%0t] APB: write 0x%03h pslverr %0b, expected %0b", $time, addr, error,
               expect_error);
      errors++;
    end
    if (waits != 0) begin
      $display("[%0t] APB: write 0x%03h took %0d wait states", $time, addr, waits);
      errors++;
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    int waits;
    transfer(1'b0, addr, 32'h0, 4'h0, data, error, waits);
    if (waits != 1) begin
      $display("[%0t] APB: read 0x%03h took %0d wait states", $time, addr, waits);
      errors++;
    end
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] value,
                             input logic [31:0] mask);
    logic [31:0] data;
    logic error;
    read(addr, data, error);
    if (error) begin
      $display("[%0t] APB: read 0x%03h answered pslverr", $time, addr);
      errors++;
    end
    if ((data & mask) !== (value & mask)) begin
      $display("[%0t] APB: read 0x%03h = 0x%08h, expected 0x%08h under mask 0x%08h", $time, addr,
               data, value, mask);
      errors++;
    end
  endtask

  task automatic read_error(input logic [11:0] addr);
    logic [31:0] data;
    logic error;
    read(addr, data, error);
    if (!error || data !== 32'h0) begin
      $display("[%0t] APB: unmapped read 0x%03h gave 0x%08h pslverr %0b", $time, addr, data, error);
      errors++;
    end
  endtask

endmodule
