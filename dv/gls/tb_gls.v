// Gate-level and RTL testbench of the whole block, driven by a stimulus file.
`timescale 1ps / 1ps

module tb_gls;

  localparam HALF_PERIOD = 1562;
  localparam QUEUE_DEPTH = 8192;
  localparam REPORT_LIMIT = 20;
  localparam ERROR_LIMIT = 200;
  localparam READY_LIMIT = 16;

  // BLOCK PORTS
  reg clk;
  reg rst_n;
  reg [47:0] adc_data;
  reg read_gate;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [6:0] phase_word;
  wire [7:0] dec_nrz;
  wire [7:0] dec_erasure;
  wire dec_valid;
  wire dec_first;
  wire dec_last;
  wire dec_replay;
  wire dec_abort;
  wire [7:0] dec_tag;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  crb_rdc dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .phase_word(phase_word),
      .dec_nrz(dec_nrz),
      .dec_erasure(dec_erasure),
      .dec_valid(dec_valid),
      .dec_first(dec_first),
      .dec_last(dec_last),
      .dec_replay(dec_replay),
      .dec_abort(dec_abort),
      .dec_tag(dec_tag),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // CLOCK AND CYCLE COUNT
  reg [8*40-1:0] test_name;
  integer cycle;
  integer budget;
  integer errors;

  integer progress;

  initial begin
    clk = 1'b0;
    cycle = 0;
    budget = 0;
    errors = 0;
    if (!$value$plusargs("progress=%d", progress)) progress = 0;
  end

  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (budget != 0 && cycle >= budget) begin
      $display("[cycle %0d] watchdog: stimulus budget of %0d clocks spent", cycle, budget);
      $display("GLS %0s FAIL (watchdog, %0d errors before it)", test_name, errors);
      $finish;
    end
  end

  task fail;
    input [8*160-1:0] text;
    begin
      errors = errors + 1;
      if (errors <= 4 * REPORT_LIMIT) $display("[cycle %0d] ERROR %0s", cycle, text);
    end
  endtask

  // OUTPUT CHECKS
  // Outputs are sampled on the falling edge, half a clock after the edge
  // that set them.
  reg in_reset;
  reg released;
  reg in_pass;
  integer x_reports;
  integer x_count[0:15];
  integer x_first[0:15];
  reg [8*16-1:0] x_name[0:15];
  integer x_index;

  initial begin
    for (x_index = 0; x_index < 16; x_index = x_index + 1) x_count[x_index] = 0;
    in_reset  = 1'b0;
    released  = 1'b0;
    in_pass   = 1'b0;
    x_reports = 0;
  end

  // Bits of a value as text, most significant first
  reg [8*32-1:0] bit_text;

  function [7:0] bit_char;
    input value;
    begin
      if (value === 1'bx) bit_char = "x";
      else if (value === 1'bz) bit_char = "z";
      else bit_char = value ? "1" : "0";
    end
  endfunction

  task make_bit_text;
    input [31:0] value;
    input integer width;
    integer bit_index;
    begin
      bit_text = "";
      for (bit_index = width - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        bit_text = {bit_text[8*31-1:0], bit_char(value[bit_index])};
      end
    end
  endtask

  task check_known;
    input integer index;
    input [8*16-1:0] name;
    input [31:0] value;
    input integer width;
    integer bit_index;
    reg unknown;
    begin
      unknown = 1'b0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) unknown = 1'b1;
      end
      if (unknown) begin
        errors = errors + 1;
        x_reports = x_reports + 1;
        if (x_count[index] == 0) begin
          x_first[index] = cycle;
          x_name[index]  = name;
        end
        x_count[index] = x_count[index] + 1;
        if (x_reports <= REPORT_LIMIT) begin
          make_bit_text(value, width);
          $display("[cycle %0d] ERROR %0s is %0s after the reset release", cycle, name, bit_text);
        end
      end
    end
  endtask

  task check_reset_value;
    input [8*16-1:0] name;
    input [31:0] value;
    input integer width;
    integer bit_index;
    reg wrong;
    begin
      wrong = 1'b0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (value[bit_index] !== 1'b0) wrong = 1'b1;
      end
      if (wrong) begin
        errors = errors + 1;
        x_reports = x_reports + 1;
        if (x_reports <= REPORT_LIMIT) begin
          make_bit_text(value, width);
          $display("[cycle %0d] ERROR %0s is %0s in reset, expected 0", cycle, name, bit_text);
        end
      end
    end
  endtask

  task check_outputs;
    begin
      if (in_reset) begin
        check_reset_value("dec_valid", dec_valid, 1);
        check_reset_value("dec_first", dec_first, 1);
        check_reset_value("dec_last", dec_last, 1);
        check_reset_value("dec_replay", dec_replay, 1);
        check_reset_value("dec_abort", dec_abort, 1);
        check_reset_value("dec_nrz", dec_nrz, 8);
        check_reset_value("dec_erasure", dec_erasure, 8);
        check_reset_value("dec_tag", dec_tag, 8);
        check_reset_value("phase_word", phase_word, 7);
        check_reset_value("irq", irq, 1);
        check_reset_value("pready", pready, 1);
        check_reset_value("pslverr", pslverr, 1);
        check_reset_value("prdata", prdata, 32);
      end else if (released) begin
        check_known(0, "dec_valid", dec_valid, 1);
        check_known(1, "dec_first", dec_first, 1);
        check_known(2, "dec_last", dec_last, 1);
        check_known(3, "dec_replay", dec_replay, 1);
        check_known(4, "dec_abort", dec_abort, 1);
        check_known(5, "dec_erasure", dec_erasure, 8);
        check_known(6, "phase_word", phase_word, 7);
        check_known(7, "irq", irq, 1);
        check_known(8, "pready", pready, 1);
        check_known(9, "pslverr", pslverr, 1);
        if (dec_valid === 1'b1) begin
          check_known(10, "dec_nrz", dec_nrz, 8);
          check_known(11, "dec_tag", dec_tag, 8);
        end
      end
    end
  endtask

  // DECODER SCOREBOARD
  // Expected beats come from the stimulus file in delivery order. flags:
  // [0] first, [1] last, [2] replay, [3] abort.
  reg [7:0] expect_nrz[0:QUEUE_DEPTH-1];
  reg [7:0] expect_erasure[0:QUEUE_DEPTH-1];
  reg [3:0] expect_flags[0:QUEUE_DEPTH-1];
  reg [7:0] expect_tag[0:QUEUE_DEPTH-1];
  integer queue_head;
  integer queue_tail;
  integer beats_seen;
  reg [8*160-1:0] message;

  initial begin
    queue_head = 0;
    queue_tail = 0;
    beats_seen = 0;
  end

  // A run that stops printing these lines is stuck inside one time step,
  // which no cycle count can catch, so the make recipe bounds its wall time.
  always @(posedge clk) begin
    if (progress > 0 && cycle % progress == 0) begin
      $display("[cycle %0d] progress, %0d beats checked, %0d errors", cycle, beats_seen, errors);
      $fflush;
    end
  end

  task check_beat;
    reg [3:0] flags;
    begin
      flags = {dec_abort, dec_replay, dec_last, dec_first};
      if (queue_head == queue_tail) begin
        $sformat(message, "unexpected decoder beat nrz %h flags %b tag %h", dec_nrz, flags,
                 dec_tag);
        fail(message);
      end else begin
        if (dec_nrz !== expect_nrz[queue_head] || dec_erasure !== expect_erasure[queue_head] ||
            flags !== expect_flags[queue_head] || dec_tag !== expect_tag[queue_head]) begin
          $sformat(message, "beat %0d: nrz %h erasure %h flags %b tag %h, expected %h %h %b %h",
                   queue_head, dec_nrz, dec_erasure, flags, dec_tag, expect_nrz[queue_head],
                   expect_erasure[queue_head], expect_flags[queue_head], expect_tag[queue_head]);
          fail(message);
        end
        queue_head = queue_head + 1;
      end
      beats_seen = beats_seen + 1;
    end
  endtask

  always @(negedge clk) begin
    check_outputs;
    if (released && !in_reset) begin
      if (dec_valid === 1'b1) begin
        if (!in_pass && dec_first !== 1'b1) fail("decoder beat outside a sector without first");
        if (in_pass && dec_first === 1'b1) fail("first beat inside a sector");
        check_beat;
        in_pass = (dec_last === 1'b1) ? 1'b0 : 1'b1;
      end else if (in_pass) begin
        fail("dec_valid low between the first and the last beat");
      end
    end
  end

  // APB MASTER
  // Signals change on the falling edge and the response is sampled there.
  reg [31:0] apb_rdata;
  reg apb_error;
  integer apb_waits;

  task apb_transfer;
    input write;
    input [11:0] addr;
    input [31:0] data;
    input [3:0] strb;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? data : 32'h0;
      pstrb = write ? strb : 4'h0;
      @(negedge clk);
      penable   = 1'b1;
      apb_waits = 0;
      while (pready !== 1'b1 && apb_waits < READY_LIMIT) begin
        @(negedge clk);
        apb_waits = apb_waits + 1;
      end
      apb_rdata = prdata;
      apb_error = pslverr;
      if (pready !== 1'b1) begin
        $sformat(message, "no pready at 0x%h", addr);
        fail(message);
      end
      @(posedge clk);
      #1;
      psel = 1'b0;
      penable = 1'b0;
    end
  endtask

  task apb_write;
    input [11:0] addr;
    input [31:0] data;
    input [3:0] strb;
    begin
      apb_transfer(1'b1, addr, data, strb);
      if (apb_error !== 1'b0) begin
        $sformat(message, "write 0x%h answered pslverr %b", addr, apb_error);
        fail(message);
      end
      if (apb_waits != 0) begin
        $sformat(message, "write 0x%h took %0d wait states", addr, apb_waits);
        fail(message);
      end
    end
  endtask

  task apb_read;
    input [11:0] addr;
    begin
      apb_transfer(1'b0, addr, 32'h0, 4'h0);
      if (apb_error !== 1'b0) begin
        $sformat(message, "read 0x%h answered pslverr %b", addr, apb_error);
        fail(message);
      end
      if (apb_waits != 1) begin
        $sformat(message, "read 0x%h took %0d wait states", addr, apb_waits);
        fail(message);
      end
    end
  endtask

  // STREAM AND RESET
  reg gate_level;

  task drive_idle;
    begin
      read_gate = gate_level;
      adc_data  = 48'h0;
    end
  endtask

  task apply_reset;
    input integer clocks;
    begin
      @(posedge clk);
      #(HALF_PERIOD / 3);
      rst_n = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 12'h0;
      pwdata = 32'h0;
      pstrb = 4'h0;
      pprot = 3'h0;
      drive_idle;
      in_reset = 1'b1;
      in_pass  = 1'b0;
      #1;
      check_outputs;
      repeat (clocks) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
      in_reset = 1'b0;
      released = 1'b1;
      @(posedge clk);
      @(posedge clk);
    end
  endtask

  // VERDICT
  task finish_run;
    begin
      for (x_index = 0; x_index < 16; x_index = x_index + 1) begin
        if (x_count[x_index] != 0) begin
          $display("unknown output %0s: %0d sampled clocks, first at cycle %0d", x_name[x_index],
                   x_count[x_index], x_first[x_index]);
        end
      end
      $display("[cycle %0d] %0d decoder beats checked, %0d errors", cycle, beats_seen, errors);
      if (errors == 0 && released) $display("GLS %0s PASS", test_name);
      else $display("GLS %0s FAIL (%0d errors)", test_name, errors);
      $finish;
    end
  endtask

  // A run that fails on every clock stops here. It would otherwise wait out
  // every poll and beat time-out of the stimulus, which takes the better part
  // of an hour on the netlist.
  always @(negedge clk) begin
    if (errors >= ERROR_LIMIT) begin
      $display("[cycle %0d] stopped at %0d errors", cycle, errors);
      finish_run;
    end
  end

  // COMMAND INTERPRETER
  reg [8*400-1:0] stim_path;
  reg [8*8-1:0] command;
  reg [8*200-1:0] line;
  integer stim;
  integer scanned;
  integer count;
  integer start;
  integer done;
  reg [47:0] word;
  reg [31:0] arg_addr;
  reg [31:0] arg_value;
  reg [31:0] arg_mask;
  reg [31:0] arg_extra;
  reg [31:0] arg_tag;

  task expect_fields;
    input integer wanted;
    begin
      if (scanned != wanted) begin
        $display("GLS %0s FAIL (stimulus line %0s has %0d fields, expected %0d)", test_name,
                 command, scanned, wanted);
        $finish;
      end
    end
  endtask

  initial begin
    rst_n = 1'bx;
    adc_data = {48{1'bx}};
    read_gate = 1'bx;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = {12{1'bx}};
    pwdata = {32{1'bx}};
    pstrb = {4{1'bx}};
    pprot = {3{1'bx}};
    gate_level = 1'b0;
    done = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unnamed";
    if (!$value$plusargs("stim=%s", stim_path)) begin
      $display("GLS %0s FAIL (no +stim file given)", test_name);
      $finish;
    end
    stim = $fopen(stim_path, "r");
    if (stim == 0) begin
      $display("GLS %0s FAIL (cannot open %0s)", test_name, stim_path);
      $finish;
    end

    while (!done) begin
      scanned = $fscanf(stim, "%s", command);
      if (scanned != 1) begin
        $display("GLS %0s FAIL (stimulus ends without END)", test_name);
        $finish;
      end
      case (command)
        "BUDGET": begin
          scanned = $fscanf(stim, "%h", budget);
          expect_fields(1);
        end
        "NOTE": begin
          scanned = $fgets(line, stim);
          if (line[7:0] == 8'h0a) line = line >> 8;
          $display("[cycle %0d] %0s", cycle, line);
        end
        "X": begin
          scanned = $fscanf(stim, "%h", count);
          expect_fields(1);
          repeat (count) @(posedge clk);
        end
        "G": begin
          scanned = $fscanf(stim, "%h", arg_value);
          expect_fields(1);
          gate_level = arg_value[0];
          @(negedge clk);
          drive_idle;
        end
        "RST": begin
          scanned = $fscanf(stim, "%h", count);
          expect_fields(1);
          apply_reset(count);
        end
        "W": begin
          scanned = $fscanf(stim, "%h %h %h", arg_addr, arg_value, arg_mask);
          expect_fields(3);
          apb_write(arg_addr[11:0], arg_value, arg_mask[3:0]);
        end
        "R": begin
          scanned = $fscanf(stim, "%h %h %h", arg_addr, arg_value, arg_mask);
          expect_fields(3);
          apb_read(arg_addr[11:0]);
          if ((apb_rdata & arg_mask) !== (arg_value & arg_mask)) begin
            $sformat(message, "read 0x%h = 0x%h, expected 0x%h under mask 0x%h", arg_addr[11:0],
                     apb_rdata, arg_value, arg_mask);
            fail(message);
          end
        end
        "P": begin
          scanned = $fscanf(stim, "%h %h %h %h", arg_addr, arg_value, arg_mask, arg_extra);
          expect_fields(4);
          start = cycle;
          apb_read(arg_addr[11:0]);
          while ((apb_rdata & arg_mask) !== (arg_value & arg_mask) && cycle - start < arg_extra)
          apb_read(arg_addr[11:0]);
          if ((apb_rdata & arg_mask) !== (arg_value & arg_mask)) begin
            $sformat(message, "poll 0x%h = 0x%h, expected 0x%h under mask 0x%h after %0d clocks",
                     arg_addr[11:0], apb_rdata, arg_value, arg_mask, cycle - start);
            fail(message);
          end
        end
        "I": begin
          scanned = $fscanf(stim, "%h", count);
          expect_fields(1);
          repeat (count) begin
            @(negedge clk);
            read_gate = 1'b0;
            adc_data  = 48'h0;
          end
          @(negedge clk);
          drive_idle;
        end
        "C": begin
          scanned = $fscanf(stim, "%h", count);
          expect_fields(1);
          repeat (count) @(posedge clk);
        end
        "B": begin
          scanned = $fscanf(stim, "%h %h", arg_value, word);
          expect_fields(2);
          @(negedge clk);
          read_gate = arg_value[0];
          adc_data  = word;
        end
        "E": begin
          scanned = $fscanf(stim, "%h %h %h %h", arg_value, arg_mask, arg_extra, arg_tag);
          expect_fields(4);
          if (queue_tail >= QUEUE_DEPTH) begin
            $display("GLS %0s FAIL (expected beat queue full)", test_name);
            $finish;
          end
          expect_nrz[queue_tail] = arg_value[7:0];
          expect_erasure[queue_tail] = arg_mask[7:0];
          expect_flags[queue_tail] = arg_extra[3:0];
          expect_tag[queue_tail] = arg_tag[7:0];
          queue_tail = queue_tail + 1;
        end
        "WD": begin
          scanned = $fscanf(stim, "%h", count);
          expect_fields(1);
          start = cycle;
          while (queue_head != queue_tail && cycle - start < count) @(posedge clk);
          if (queue_head != queue_tail) begin
            $sformat(message, "%0d expected decoder beats missing after %0d clocks",
                     queue_tail - queue_head, count);
            fail(message);
          end
        end
        "Q": begin
          scanned = $fscanf(stim, "%h", arg_value);
          expect_fields(1);
          @(negedge clk);
          if (irq !== arg_value[0]) begin
            $sformat(message, "irq is %b, expected %b", irq, arg_value[0]);
            fail(message);
          end
        end
        "END": begin
          done = 1;
        end
        default: begin
          $display("GLS %0s FAIL (unknown stimulus command %0s)", test_name, command);
          $finish;
        end
      endcase
    end

    repeat (4) @(posedge clk);
    if (queue_head != queue_tail) fail("expected decoder beats left at the end");
    finish_run;
  end

endmodule
