// Unit testbench of the tentative detector, replaying the model's beat vectors for many tables.
module crb_fdts_tb;

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam int LANES = CRB_LANES;
  localparam int CLOCK_HALF_PS = 1562;
  localparam int DRAIN_CLOCKS = CRB_FDTS_LATENCY + 4;
  localparam int SETTLE_CLOCKS = 4;
  localparam int RESET_CLOCKS = 3;
  localparam int REPORT_LIMIT = 10;

  // register offsets inside a plane and a term block
  localparam int PLANE_TRIT = 'h00;
  localparam int PLANE_BASE = 'h04;
  localparam int PLANE_FB0 = 'h08;
  localparam int MAP_CODE = 'h00;
  localparam int MAP_CTX = 'h04;

  // DUT
  logic clk;
  logic rst_n;
  logic [LANES*CRB_EQ_W-1:0] eq_data;
  logic [CRB_SB_W-1:0] eq_sb;
  logic [31:0] regs_target;
  logic [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] regs_fdts_trit;
  logic [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] regs_fdts_base;
  logic [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] regs_fdts_fb;
  logic [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] regs_fdts_code;
  logic [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] regs_fdts_ctx;
  logic [LANES-1:0] fdts_dec;
  logic [LANES*CRB_EQ_W-1:0] fdts_ideal;
  logic [LANES*CRB_ERR_W-1:0] fdts_err;
  logic [LANES*CRB_EQ_W-1:0] fdts_eq;
  logic [CRB_SB_W-1:0] fdts_sb;

  crb_fdts #(
      .LANES(LANES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .eq_data       (eq_data),
      .eq_sb         (eq_sb),
      .regs_target   (regs_target),
      .regs_fdts_trit(regs_fdts_trit),
      .regs_fdts_base(regs_fdts_base),
      .regs_fdts_fb  (regs_fdts_fb),
      .regs_fdts_code(regs_fdts_code),
      .regs_fdts_ctx (regs_fdts_ctx),
      .fdts_dec      (fdts_dec),
      .fdts_ideal    (fdts_ideal),
      .fdts_err      (fdts_err),
      .fdts_eq       (fdts_eq),
      .fdts_sb       (fdts_sb)
  );

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS * 1ps) clk = ~clk;
  end

  // VECTORS
  typedef struct {
    bit sos;
    bit valid;
    int y[LANES];
    bit dec[LANES];
    bit uniq[LANES];
    int ideal[LANES];
    int err[LANES];
    bit in_sector;
    bit eos;
    logic [CRB_SB_W-1:0] sb;
  } beat_t;

  beat_t beats[$];

  function automatic void read_vectors(input string path);
    int fd;
    int status;
    beat_t beat;
    beats.delete();
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      int sos, valid;
      status = $fscanf(fd, "%d %d", sos, valid);
      if (status != 2) break;
      beat.sos   = (sos != 0);
      beat.valid = (valid != 0);
      for (int lane = 0; lane < LANES; lane++) status += $fscanf(fd, "%d", beat.y[lane]);
      for (int lane = 0; lane < LANES; lane++) begin
        int value;
        status += $fscanf(fd, "%d", value);
        beat.dec[lane] = (value != 0);
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int value;
        status += $fscanf(fd, "%d", value);
        beat.uniq[lane] = (value != 0);
      end
      for (int lane = 0; lane < LANES; lane++) status += $fscanf(fd, "%d", beat.ideal[lane]);
      for (int lane = 0; lane < LANES; lane++) status += $fscanf(fd, "%d", beat.err[lane]);
      if (status != 2 + 5 * LANES) $fatal(1, "%s: short line %0d", path, beats.size() + 1);
      beat.in_sector = 1'b0;
      beat.eos = 1'b0;
      beat.sb = '0;
      beats.push_back(beat);
    end
    $fclose(fd);
    if (beats.size() == 0) $fatal(1, "%s: no beats", path);
  endfunction

  // A sector runs from its start beat to the last valid beat before the next
  // start. Invalid beats inside it are driven valid, because a sector is
  // contiguous at the port, and the model decides them like any other beat.
  function automatic void frame_sectors(input int tag_seed);
    int start;
    int last;
    start = -1;
    for (int index = 0; index <= beats.size(); index++) begin
      if (index == beats.size() || beats[index].sos) begin
        if (start >= 0) begin
          last = start;
          for (int scan = start; scan < index; scan++) if (beats[scan].valid) last = scan;
          for (int scan = start; scan <= last; scan++) beats[scan].in_sector = 1'b1;
          beats[last].eos = 1'b1;
        end
        start = index;
      end
    end
    for (int index = 0; index < beats.size(); index++) begin
      logic [CRB_SB_W-1:0] sb;
      sb = '0;
      sb[CRB_SB_VALID] = beats[index].in_sector;
      sb[CRB_SB_SOS] = beats[index].sos;
      sb[CRB_SB_EOS] = beats[index].eos;
      sb[CRB_SB_REPLAY] = beats[index].in_sector & tag_seed[0];
      sb[CRB_SB_FAULT] = beats[index].in_sector & ($urandom_range(15) == 0);
      sb[CRB_SB_TAG_LSB+:CRB_TAG_W] = beats[index].in_sector ? CRB_TAG_W'(tag_seed + index) : '0;
      beats[index].sb = sb;
    end
  endfunction

  // TABLES
  function automatic void load_tables(input string path);
    int fd;
    int address;
    int value;
    int writes;
    regs_target = '0;
    regs_fdts_trit = '0;
    regs_fdts_base = '0;
    regs_fdts_fb = '0;
    regs_fdts_code = '0;
    regs_fdts_ctx = '0;
    writes = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%h %h", address, value
    ) == 2) begin
      int plane_end;
      int map_end;
      plane_end = int'(CRB_REG_FDTS_PLANE0) + CRB_FDTS_PLANES * int'(CRB_REG_FDTS_PLANE_STRIDE);
      map_end   = int'(CRB_REG_FDTS_MAP0) + CRB_FDTS_TERMS * int'(CRB_REG_FDTS_MAP_STRIDE);
      writes++;
      if (address == int'(CRB_REG_EQ_TARGET)) begin
        regs_target = value;
      end else if (address >= int'(CRB_REG_FDTS_PLANE0) && address < plane_end) begin
        int plane;
        int offset;
        plane  = (address - int'(CRB_REG_FDTS_PLANE0)) / int'(CRB_REG_FDTS_PLANE_STRIDE);
        offset = (address - int'(CRB_REG_FDTS_PLANE0)) % int'(CRB_REG_FDTS_PLANE_STRIDE);
        if (offset == PLANE_TRIT) begin
          regs_fdts_trit[plane*CRB_FDTS_TRIT_W+:CRB_FDTS_TRIT_W] = value[CRB_FDTS_TRIT_W-1:0];
        end else if (offset == PLANE_BASE) begin
          regs_fdts_base[plane*CRB_FDTS_BASE_W+:CRB_FDTS_BASE_W] = value[CRB_FDTS_BASE_W-1:0];
        end else if (offset >= PLANE_FB0 && offset < PLANE_FB0 + 4 * CRB_FDTS_FB_TAPS && offset % 4 == 0)
        begin
          int tap;
          tap = (offset - PLANE_FB0) / 4;
          regs_fdts_fb[(plane*CRB_FDTS_FB_TAPS+tap)*CRB_FDTS_FB_W+:CRB_FDTS_FB_W] =
              value[CRB_FDTS_FB_W-1:0];
        end else begin
          $fatal(1, "%s: unexpected plane register %h", path, address);
        end
      end else if (address >= int'(CRB_REG_FDTS_MAP0) && address < map_end) begin
        int term;
        int offset;
        term   = (address - int'(CRB_REG_FDTS_MAP0)) / int'(CRB_REG_FDTS_MAP_STRIDE);
        offset = (address - int'(CRB_REG_FDTS_MAP0)) % int'(CRB_REG_FDTS_MAP_STRIDE);
        if (offset == MAP_CODE) begin
          regs_fdts_code[term*CRB_FDTS_CODE_W+:CRB_FDTS_CODE_W] = value[CRB_FDTS_CODE_W-1:0];
        end else if (offset == MAP_CTX) begin
          regs_fdts_ctx[term*CRB_FDTS_CTX+:CRB_FDTS_CTX] = value[CRB_FDTS_CTX-1:0];
        end else begin
          $fatal(1, "%s: unexpected map register %h", path, address);
        end
      end else begin
        $fatal(1, "%s: unexpected register %h", path, address);
      end
    end
    $fclose(fd);
    if (writes == 0) $fatal(1, "%s: no register writes", path);
  endfunction

  // SCOREBOARD
  int in_flight[$];  // beat index per clock, -1 for idle
  int samples;
  int unique_count;
  int mismatches;
  int nonunique;
  int tie_mismatches;
  int output_mismatches;
  int sideband_mismatches;
  int reports;
  int total_failures = 0;

  function automatic void check_beat(input int index);
    beat_t beat;
    beat = beats[index];
    if (fdts_sb !== beat.sb) begin
      sideband_mismatches++;
      if (reports++ < REPORT_LIMIT)
        $display("  beat %0d: sideband %h expected %h", index, fdts_sb, beat.sb);
    end
    if (!beat.valid) return;
    for (int lane = 0; lane < LANES; lane++) begin
      int ideal;
      int err;
      int sample;
      ideal  = int'(signed'(fdts_ideal[lane*CRB_EQ_W+:CRB_EQ_W]));
      err    = int'(signed'(fdts_err[lane*CRB_ERR_W+:CRB_ERR_W]));
      sample = int'(signed'(fdts_eq[lane*CRB_EQ_W+:CRB_EQ_W]));
      samples++;
      if (beat.uniq[lane]) begin
        unique_count++;
        if (fdts_dec[lane] !== beat.dec[lane]) begin
          mismatches++;
          if (reports++ < REPORT_LIMIT)
            $display("  beat %0d lane %0d: decision %b, brute force %b", index, lane,
                     fdts_dec[lane], beat.dec[lane]);
        end
      end else begin
        nonunique++;
        if (fdts_dec[lane] !== beat.dec[lane]) begin
          tie_mismatches++;
          if (reports++ < REPORT_LIMIT)
            $display("  beat %0d lane %0d: tied decision %b, tie rule %b", index, lane,
                     fdts_dec[lane], beat.dec[lane]);
        end
      end
      if (ideal != beat.ideal[lane] || err != beat.err[lane] || sample != beat.y[lane]) begin
        output_mismatches++;
        if (reports++ < REPORT_LIMIT)
          $display("  beat %0d lane %0d: ideal %0d err %0d eq %0d, expected %0d %0d %0d", index,
                   lane, ideal, err, sample, beat.ideal[lane], beat.err[lane], beat.y[lane]);
      end
    end
  endfunction

  // DRIVER
  task automatic drive_idle(input int clocks);
    repeat (clocks) begin
      @(negedge clk);
      if (in_flight.size() > CRB_FDTS_LATENCY - 1) begin
        int index;
        index = in_flight.pop_front();
        if (index >= 0) check_beat(index);
        else if (fdts_sb[CRB_SB_VALID]) begin
          sideband_mismatches++;
          $display("  valid output beat with no sector beat in flight");
        end
      end
      for (int lane = 0; lane < LANES; lane++)
      eq_data[lane*CRB_EQ_W+:CRB_EQ_W] = CRB_EQ_W'($urandom_range(2 ** CRB_EQ_W - 1));
      eq_sb = '0;
      in_flight.push_back(-1);
    end
  endtask

  task automatic drive_beats(input int first, input int last);
    for (int index = first; index <= last; index++) begin
      @(negedge clk);
      if (in_flight.size() > CRB_FDTS_LATENCY - 1) begin
        int previous;
        previous = in_flight.pop_front();
        if (previous >= 0) check_beat(previous);
      end
      for (int lane = 0; lane < LANES; lane++)
      eq_data[lane*CRB_EQ_W+:CRB_EQ_W] = CRB_EQ_W'(beats[index].y[lane]);
      eq_sb = beats[index].sb;
      in_flight.push_back(index);
    end
  endtask

  // Reset arrives between clock edges in mid-sector; the beats in flight are
  // dropped, and the file restarts in the first clock after release.
  task automatic mid_sector_reset(input int stop);
    drive_beats(0, stop);
    #(CLOCK_HALF_PS / 3 * 1ps);
    rst_n = 1'b0;
    in_flight.delete();
    #(1ps);
    if (fdts_sb !== '0) begin
      sideband_mismatches++;
      $display("  sideband %h during reset", fdts_sb);
    end
    repeat (RESET_CLOCKS) @(posedge clk);
    #(CLOCK_HALF_PS / 2 * 1ps);
    rst_n = 1'b1;
  endtask

  task automatic run_case(input string name, input string apb_path, input string vector_path,
                          input bit with_reset, input int min_samples, input int case_index);
    samples = 0;
    unique_count = 0;
    mismatches = 0;
    nonunique = 0;
    tie_mismatches = 0;
    output_mismatches = 0;
    sideband_mismatches = 0;
    reports = 0;

    // tables change only with no sector in the detector
    drive_idle(DRAIN_CLOCKS);
    load_tables(apb_path);
    drive_idle(SETTLE_CLOCKS);

    read_vectors(vector_path);
    frame_sectors(case_index * 37);
    if (!beats[0].sos) $fatal(1, "%s: first beat is not a sector start", vector_path);
    if (with_reset) mid_sector_reset(beats.size() / 2);
    drive_beats(0, beats.size() - 1);
    drive_idle(DRAIN_CLOCKS);

    $display(
        "fdts case %-12s target %08h samples %6d unique %6d mismatches %0d nonunique %0d tie_mismatches %0d output_mismatches %0d sideband_mismatches %0d",
        name, regs_target, samples, unique_count, mismatches, nonunique, tie_mismatches,
        output_mismatches, sideband_mismatches);
    if (samples < min_samples || unique_count == 0) begin
      $display("fdts case %s: FAIL, %0d samples checked, %0d required", name, samples,
               min_samples);
      total_failures++;
    end
    total_failures += mismatches + tie_mismatches + output_mismatches + sideband_mismatches;
  endtask

  // DIRECTED SATURATION CASES
  // One plane (plane 0 must fire) with bases and feedback coefficients large
  // enough to saturate the plane difference or the context offsets. The
  // expected decisions come from the bit-true classifier below, and the ideal
  // sample and error from those decisions and the target.
  localparam int DIFF_MAX = 2 ** CRB_FDTS_CMP_W - 1;
  localparam int OFFSET_MAX = 2 ** (CRB_FDTS_CMP_W - 1) - 1;
  localparam int DIRECTED_BEATS = 400;

  function automatic int clamp(input int value, input int low, input int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic int tap(input logic [31:0] target, input int index);
    return int'(signed'(target[index*CRB_TARGET_W+:CRB_TARGET_W]));
  endfunction

  function automatic int trit_value(input logic [1:0] field);
    return (field == 2'b01) ? 1 : (field == 2'b11) ? -1 : 0;
  endfunction

  function automatic int sign_of(input bit value);
    return value ? 1 : -1;
  endfunction

  task automatic run_directed(input string name, input logic [31:0] target,
                              input logic [CRB_FDTS_TRIT_W-1:0] trit, input int base,
                              input int fb0, input int fb1, input int fb2, input int case_index);
    int symbols;
    int y[$];
    bit x[$];
    samples = 0;
    unique_count = 0;
    mismatches = 0;
    nonunique = 0;
    tie_mismatches = 0;
    output_mismatches = 0;
    sideband_mismatches = 0;
    reports = 0;

    drive_idle(DRAIN_CLOCKS);
    regs_target = target;
    regs_fdts_trit = '0;
    regs_fdts_base = '0;
    regs_fdts_fb = '0;
    regs_fdts_code = '0;
    regs_fdts_ctx = '0;
    regs_fdts_trit[CRB_FDTS_TRIT_W-1:0] = trit;
    regs_fdts_base[CRB_FDTS_BASE_W-1:0] = CRB_FDTS_BASE_W'(base);
    regs_fdts_fb[0*CRB_FDTS_FB_W+:CRB_FDTS_FB_W] = CRB_FDTS_FB_W'(fb0);
    regs_fdts_fb[1*CRB_FDTS_FB_W+:CRB_FDTS_FB_W] = CRB_FDTS_FB_W'(fb1);
    regs_fdts_fb[2*CRB_FDTS_FB_W+:CRB_FDTS_FB_W] = CRB_FDTS_FB_W'(fb2);
    regs_fdts_code[1:0] = 2'b01;
    regs_fdts_ctx[CRB_FDTS_CTX-1:0] = '1;
    drive_idle(SETTLE_CLOCKS);

    // samples, with full-scale codes mixed in
    symbols = DIRECTED_BEATS * LANES;
    for (int n = 0; n < symbols + LANES; n++) begin
      int pick;
      pick = int'($urandom_range(19));
      y.push_back(pick == 0 ? -128 : pick == 1 ? 127 : int'($urandom_range(255)) - 128);
    end

    // bit-true decisions, priors -1 before the sector
    for (int m = 0; m < symbols; m++) begin
      int u0, u1, u2, diff, offset;
      bit prior1, prior2, prior3;
      u0 = tap(target, 0) * y[m] + tap(target, 1) * y[m+1] + tap(target, 2) * y[m+2];
      u1 = tap(target, 0) * y[m+1] + tap(target, 1) * y[m+2];
      u2 = tap(target, 0) * y[m+2];
      diff = 4 * (trit_value(trit[1:0]) * u0 + trit_value(trit[3:2]) * u1 +
                  trit_value(trit[5:4]) * u2) - base;
      prior1 = (m >= 1) ? x[m-1] : 1'b0;
      prior2 = (m >= 2) ? x[m-2] : 1'b0;
      prior3 = (m >= 3) ? x[m-3] : 1'b0;
      offset = fb0 * sign_of(prior1) + fb1 * sign_of(prior2) + fb2 * sign_of(prior3);
      x.push_back(clamp(diff, -DIFF_MAX - 1, DIFF_MAX) >= clamp(offset, -OFFSET_MAX - 1, OFFSET_MAX));
    end

    // beats: one sector, then the beat that carries the lookahead samples
    beats.delete();
    for (int index = 0; index <= DIRECTED_BEATS; index++) begin
      beat_t beat;
      beat.sos = (index == 0);
      beat.valid = (index < DIRECTED_BEATS);
      beat.in_sector = beat.valid;
      beat.eos = (index == DIRECTED_BEATS - 1);
      for (int lane = 0; lane < LANES; lane++) begin
        int n;
        int ideal;
        n = index * LANES + lane;
        beat.y[lane] = y[n];
        beat.dec[lane] = (n < symbols) ? x[n] : 1'b0;
        beat.uniq[lane] = 1'b1;
        ideal = 0;
        for (int k = 0; k < CRB_TARGET_TAPS; k++)
          ideal += tap(target, k) * sign_of((n - k >= 0 && n - k < symbols) ? x[n-k] : 1'b0);
        beat.ideal[lane] = int'(signed'(CRB_EQ_W'(ideal)));
        beat.err[lane] = y[n] - beat.ideal[lane];
      end
      beat.sb = '0;
      beat.sb[CRB_SB_VALID] = beat.in_sector;
      beat.sb[CRB_SB_SOS] = beat.sos;
      beat.sb[CRB_SB_EOS] = beat.eos;
      beat.sb[CRB_SB_TAG_LSB+:CRB_TAG_W] = beat.in_sector ? CRB_TAG_W'(case_index * 37 + index) : '0;
      beats.push_back(beat);
    end

    drive_beats(0, beats.size() - 1);
    drive_idle(DRAIN_CLOCKS);

    $display(
        "fdts directed %-12s target %08h samples %6d bit-true decisions %6d mismatches %0d output_mismatches %0d sideband_mismatches %0d",
        name, regs_target, samples, unique_count, mismatches, output_mismatches,
        sideband_mismatches);
    if (samples == 0) total_failures++;
    total_failures += mismatches + output_mismatches + sideband_mismatches;
  endtask

  // CASES
  initial begin
    string list_path;
    int fd;
    int case_index;
    rst_n = 1'b0;
    eq_data = '0;
    eq_sb = '0;
    regs_target = '0;
    regs_fdts_trit = '0;
    regs_fdts_base = '0;
    regs_fdts_fb = '0;
    regs_fdts_code = '0;
    regs_fdts_ctx = '0;
    if (!$value$plusargs("cases=%s", list_path)) $fatal(1, "no +cases=<list>");
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    fd = $fopen(list_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", list_path);
    case_index = 0;
    forever begin
      string name;
      string apb_path;
      string vector_path;
      int with_reset;
      int min_samples;
      if ($fscanf(fd, "%s %s %s %d %d", name, apb_path, vector_path, with_reset, min_samples) != 5)
        break;
      run_case(name, apb_path, vector_path, with_reset != 0, min_samples, case_index);
      case_index++;
    end
    $fclose(fd);
    if (case_index == 0) $fatal(1, "no cases in %s", list_path);

    // difference saturated low and high, offsets saturated, then in range
    run_directed("diff_low", 32'h00FD0D20, 6'b00_00_01, 524287, 0, 0, 0, case_index++);
    run_directed("diff_high", 32'h00FD0D20, 6'b00_00_01, -524288, 0, 0, 0, case_index++);
    run_directed("offset_wide", 32'h00FD0D20, 6'b01_11_01, 0, 300000, -150000, 70000,
                 case_index++);
    run_directed("full_range", 32'h16EAF130, 6'b01_11_01, 1000, 5000, -3000, 800, case_index++);

    if (total_failures != 0) $fatal(1, "fdts unit: FAIL, %0d failures", total_failures);
    $display("fdts unit: PASS, %0d cases", case_index);
    $finish;
  end

endmodule

bind crb_fdts crb_fdts_sva #(
    .LANES(LANES),
    .EQ_W (CRB_EQ_W),
    .ERR_W(CRB_ERR_W),
    .SB_W (CRB_SB_W)
) u_crb_fdts_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .eq_data   (eq_data),
    .eq_sb     (eq_sb),
    .fdts_dec  (fdts_dec),
    .fdts_ideal(fdts_ideal),
    .fdts_err  (fdts_err),
    .fdts_eq   (fdts_eq),
    .fdts_sb   (fdts_sb)
);
