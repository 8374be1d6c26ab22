// Replays model vectors through crb_vit and checks every output beat.
module tb_crb_vit;
  `include "crb_defs.vh"

  localparam int Latency = CRB_VIT_LATENCY;
  localparam int SettleClocks = CRB_SFE_LATENCY + CRB_EQ_LATENCY;  // settings lead a sector at the top level
  localparam int ResetClocks = 4;
  localparam int MaxReports = 20;

  // CHECK FLAGS
  localparam int CheckData = 1;  // bits and erasures are defined
  localparam int CheckSb = 2;  // the sideband is defined

  typedef struct packed {
    logic [CRB_LANES-1:0] bits;
    logic [CRB_LANES-1:0] erase;
    logic [CRB_SB_W-1:0]  sb;
    logic [1:0]           check;
    int                   line;
  } expect_t;

  logic clk;
  logic rst_n = 1'b0;
  logic [CRB_EQ_BUS_W-1:0] eq_data = '0;
  logic [CRB_SB_W-1:0] eq_sb = '0;
  logic frc_lol_erase = 1'b0;
  logic [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] regs_eq_target = 32'h00FD0D20;
  logic [CRB_VIT_MASK_W-1:0] regs_vit_mask = 16'hFFFF;
  logic [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift = 3'd4;
  logic [CRB_GUARD_W-1:0] regs_erase_guard = 4'd2;
  logic [CRB_GUARD_W-1:0] regs_alt_erase_guard = 4'd2;
  wire [CRB_LANES-1:0] vit_bits;
  wire [CRB_LANES-1:0] vit_erase;
  wire [CRB_SB_W-1:0] vit_sb;

  crb_vit dut (
      .clk(clk),
      .rst_n(rst_n),
      .eq_data(eq_data),
      .eq_sb(eq_sb),
      .frc_lol_erase(frc_lol_erase),
      .regs_eq_target(regs_eq_target),
      .regs_vit_mask(regs_vit_mask),
      .regs_vit_bm_shift(regs_vit_bm_shift),
      .regs_erase_guard(regs_erase_guard),
      .regs_alt_erase_guard(regs_alt_erase_guard),
      .vit_bits(vit_bits),
      .vit_erase(vit_erase),
      .vit_sb(vit_sb)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // STATE
  expect_t pending[$];
  int cycles;
  int max_cycles = 0;
  int errors = 0;
  int checked_beats = 0;
  int checked_sb = 0;
  int vector_fd = 0;
  int expect_fd = 0;
  int dump_fd = 0;
  int line_no = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (max_cycles != 0 && cycles > max_cycles) begin
      $fatal(1, "tb_crb_vit: watchdog after %0d cycles", cycles);
    end
  end

  function automatic expect_t idle_expect();
    expect_t e;
    e = '0;
    e.check = 2'(CheckSb);
    e.line = -1;
    return e;
  endfunction

  function automatic void report(string what, expect_t e);
    errors++;
    if (errors <= MaxReports) begin
      $display(
          "MISMATCH %s at cycle %0d (vector line %0d, check %0d): expected bits %02h erase %02h sb %04h, seen bits %02h erase %02h sb %04h",
          what, cycles, e.line, e.check, e.bits, e.erase, e.sb, vit_bits, vit_erase, vit_sb);
    end
  endfunction

  // Compare the outputs of this cycle with the beat sent Latency cycles ago.
  task automatic check_outputs();
    expect_t e;
    e = pending.pop_front();
    if ((e.check & 2'(CheckSb)) != 0) begin
      checked_sb++;
      if (vit_sb !== e.sb) report("sideband", e);
    end
    if ((e.check & 2'(CheckData)) != 0) begin
      checked_beats++;
      if (vit_bits !== e.bits || vit_erase !== e.erase) report("data", e);
    end
    if (dump_fd != 0 && vit_sb[CRB_SB_VALID] === 1'b1) begin
      $fwrite(dump_fd, "%02h %02h %04h\n", vit_bits, vit_erase, vit_sb);
    end
  endtask

  // One clock: outputs are checked and the next beat is driven at the
  // falling edge, so the rising edge samples a stable beat.
  task automatic cycle(input logic [CRB_EQ_BUS_W-1:0] data, input logic [CRB_SB_W-1:0] sb,
                       input logic lol, input expect_t e);
    @(negedge clk);
    check_outputs();
    eq_data = data;
    eq_sb = sb;
    frc_lol_erase = lol;
    pending.push_back(e);
  endtask

  task automatic idle_cycle();
    cycle('0, '0, 1'b0, idle_expect());
  endtask

  function automatic bit pipeline_busy();
    foreach (pending[k]) begin
      if (pending[k].sb[CRB_SB_VALID] == 1'b1) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic apply_reset(input int clocks);
    @(negedge clk);
    check_outputs();
    rst_n = 1'b0;
    eq_data = '0;
    eq_sb = '0;
    frc_lol_erase = 1'b0;
    pending.delete();
    repeat (Latency) pending.push_back(idle_expect());
    repeat (clocks) begin
      @(negedge clk);
      if (vit_sb !== '0) report("sideband in reset", idle_expect());
    end
    rst_n = 1'b1;
  endtask

  initial begin
    string vector_path;
    string expect_path;
    string dump_path;
    string kind;
    logic [63:0] data;
    logic [31:0] target;
    logic [CRB_SB_W-1:0] sb;
    logic lol;
    logic [15:0] mask;
    logic [7:0] bits;
    logic [7:0] erase;
    logic [CRB_SB_W-1:0] expect_sb;
    logic [2:0] shift;
    logic [3:0] guard;
    logic [3:0] alt_guard;
    logic [1:0] check;
    int count;
    int code;
    expect_t e;

    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "tb_crb_vit: +vectors= is required");
    if (!$value$plusargs("expected=%s", expect_path))
      $fatal(1, "tb_crb_vit: +expected= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    vector_fd = $fopen(vector_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (vector_fd == 0 || expect_fd == 0)
      $fatal(1, "tb_crb_vit: cannot open %s or %s", vector_path, expect_path);
    if ($value$plusargs("dump=%s", dump_path)) begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "tb_crb_vit: cannot write %s", dump_path);
    end

    // RESET
    repeat (Latency) pending.push_back(idle_expect());
    repeat (ResetClocks) @(negedge clk);
    rst_n = 1'b1;

    // VECTORS
    forever begin
      code = $fscanf(vector_fd, "%s", kind);
      if (code != 1) break;
      line_no++;
      if (kind == "B") begin
        code = $fscanf(vector_fd, "%h %h %h\n", data, sb, lol);
        if (code != 3) $fatal(1, "tb_crb_vit: bad beat at vector line %0d", line_no);
        code = $fscanf(expect_fd, "%h %h %h %h\n", bits, erase, expect_sb, check);
        if (code != 4)
          $fatal(1, "tb_crb_vit: expected file ends early at vector line %0d", line_no);
        e.bits = bits;
        e.erase = erase;
        e.sb = expect_sb;
        e.check = check;
        e.line = line_no;
        cycle(data, sb, lol, e);
      end else if (kind == "S") begin
        code = $fscanf(vector_fd, "%h %h %h %h %h\n", target, mask, shift, guard, alt_guard);
        if (code != 5) $fatal(1, "tb_crb_vit: bad settings at vector line %0d", line_no);
        // Settings change only with the unit drained, as a commit does.
        while (pipeline_busy()) idle_cycle();
        regs_eq_target = target;
        regs_vit_mask = mask;
        regs_vit_bm_shift = shift;
        regs_erase_guard = guard;
        regs_alt_erase_guard = alt_guard;
        repeat (SettleClocks) idle_cycle();
      end else if (kind == "R") begin
        code = $fscanf(vector_fd, "%d\n", count);
        if (code != 1) $fatal(1, "tb_crb_vit: bad reset at vector line %0d", line_no);
        apply_reset(count);
      end else begin
        $fatal(1, "tb_crb_vit: unknown record '%s' at vector line %0d", kind, line_no);
      end
    end

    // DRAIN
    repeat (Latency + 8) idle_cycle();
    code = $fscanf(expect_fd, "%s", kind);
    if (code == 1) $fatal(1, "tb_crb_vit: expected file longer than the vectors");
    $fclose(vector_fd);
    $fclose(expect_fd);
    if (dump_fd != 0) $fclose(dump_fd);

    if (checked_beats == 0) $fatal(1, "tb_crb_vit: no beat was checked");
    if (errors != 0) begin
      $fatal(1, "tb_crb_vit: FAIL %0d mismatches (%0d beats, %0d sidebands checked)", errors,
             checked_beats, checked_sb);
    end
    $display("tb_crb_vit: PASS %0d beats and %0d sidebands checked over %0d cycles", checked_beats,
             checked_sb, cycles);
    $finish;
  end
endmodule
