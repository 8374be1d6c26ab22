// Top-level testbench of crb_rdc, driven by a per-test stimulus file.
module tb_crb_rdc;

  localparam int HALF_PERIOD = 1562;  // 320 MHz, 3,125 ps rounded to whole ps
  localparam int REPORT_LIMIT = 20;
  localparam int SB_VALID = 0;
  localparam int SB_SOS = 1;
  localparam int SB_EOS = 2;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever begin
      #(HALF_PERIOD) clk = 1'b1;
      #(HALF_PERIOD + 1) clk = 1'b0;
    end
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // BLOCK
  logic [47:0] adc_data;
  logic read_gate;
  logic [6:0] phase_word;
  logic [7:0] dec_nrz;
  logic [7:0] dec_erasure;
  logic dec_valid;
  logic dec_first;
  logic dec_last;
  logic dec_replay;
  logic dec_abort;
  logic [7:0] dec_tag;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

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

  // TESTBENCH COMPONENTS
  crb_head_model u_head (
      .clk(clk),
      .phase_word(phase_word),
      .adc_data(adc_data),
      .read_gate(read_gate)
  );

  crb_apb_driver u_apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  crb_scoreboard u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .dec_nrz(dec_nrz),
      .dec_erasure(dec_erasure),
      .dec_valid(dec_valid),
      .dec_first(dec_first),
      .dec_last(dec_last),
      .dec_replay(dec_replay),
      .dec_abort(dec_abort),
      .dec_tag(dec_tag)
  );

  // PORT CHECKERS
  crb_apb_master_sva u_apb_sva (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  crb_phase_sva u_phase_sva (
      .clk(clk),
      .rst_n(rst_n),
      .phase_word(phase_word)
  );

  crb_dec_sva u_dec_sva (
      .clk(clk),
      .rst_n(rst_n),
      .dec_nrz(dec_nrz),
      .dec_erasure(dec_erasure),
      .dec_valid(dec_valid),
      .dec_first(dec_first),
      .dec_last(dec_last),
      .dec_replay(dec_replay),
      .dec_abort(dec_abort),
      .dec_tag(dec_tag)
  );

  // TENTATIVE DECISION MONITOR
  // The decisions of the detector instance are compared lane by lane with
  // the written bits, for the next sector that starts after they are queued.
  logic [ 7:0] fdts_dec;
  logic [13:0] fdts_sb;
  logic [71:0] fdts_err;
  assign fdts_dec = dut.u_fdts.fdts_dec;
  assign fdts_sb  = dut.u_fdts.fdts_sb;
  assign fdts_err = dut.u_fdts.fdts_err;

  typedef struct packed {
    logic [7:0] value;
    logic [7:0] mask;
  } decision_t;

  decision_t decisions[$];
  logic fdts_checking;
  int unsigned fdts_errors;
  int unsigned fdts_beats;

  initial begin
    fdts_checking = 1'b0;
    fdts_errors = 0;
    fdts_beats = 0;
  end

  initial
    forever begin
      @(negedge clk);
      if (rst_n && fdts_sb[SB_VALID]) begin
        if (fdts_sb[SB_SOS] && decisions.size() != 0) fdts_checking = 1'b1;
        if (fdts_checking) begin
          if (decisions.size() == 0) begin
            $display("[%0t] FDTS: sector longer than the expected decisions", $time);
            fdts_errors++;
            fdts_checking = 1'b0;
          end else begin
            decision_t want;
            want = decisions.pop_front();
            if ((fdts_dec & want.mask) !== (want.value & want.mask)) begin
              if (fdts_errors < REPORT_LIMIT) begin
                $display("[%0t] FDTS: beat %0d decisions %08b, written %08b, mask %08b", $time,
                         fdts_beats, fdts_dec, want.value, want.mask);
              end
              fdts_errors++;
            end
            fdts_beats++;
            if (fdts_sb[SB_EOS]) fdts_checking = 1'b0;
          end
        end
      end
    end

  // LOCK MONITOR
  // The tentative decisions of every modelled sector are kept with the
  // sector the head model played, in the order the sectors started. At the
  // end of a sector that asks for it, the lock rule is applied: the sampling
  // phase stays within the tolerance of its settled value (its mean from the
  // lock symbol on) and the preamble decisions are right from the lock
  // symbol on. A loop that settles a whole symbol away delivers the written
  // bits that many symbols later, so the decisions are compared at that
  // offset.
  crb_head_pkg::head_sector lock_sector;
  logic [7:0] lock_decisions[$];
  logic [71:0] lock_errors_seen[$];  // detector error of every beat, nine bits a lane
  int unsigned lock_runs;
  int unsigned lock_failures;
  int unsigned lock_checked;
  int unsigned loop_failures;
  logic [31:0] snapshot[int];
  real lock_worst_excursion;
  int lock_latest_correct;

  initial begin
    lock_sector = null;
    lock_runs = 0;
    lock_failures = 0;
    lock_checked = 0;
    loop_failures = 0;
    lock_worst_excursion = 0.0;
    lock_latest_correct = 0;
  end

  function automatic void check_lock(crb_head_pkg::head_sector sector);
    real settled;
    real worst;
    int count;
    int offset;
    int last_wrong;
    int data_errors;
    bit locked;
    settled = 0.0;
    count = 0;
    foreach (sector.phase_error[n]) begin
      if (n >= sector.lock_from) begin
        settled += sector.phase_error[n];
        count++;
      end
    end
    if (count == 0) begin
      $display("[%0t] LOCK %s: sector ends before symbol %0d", $time, sector.name,
               sector.lock_from);
      lock_failures++;
      lock_runs++;
      return;
    end
    settled = settled / count;
    if ($test$plusargs("lock_trace")) begin
      foreach (sector.phase_error[n]) begin
        if (n % 32 == 0) begin
          $display("LOCK TRACE %s symbol %0d phase error %.4f UI", sector.name, n,
                   sector.phase_error[n]);
        end
      end
    end
    worst = 0.0;
    foreach (sector.phase_error[n]) begin
      if (n >= sector.lock_from && crb_head_pkg::magnitude(sector.phase_error[n] - settled) > worst)
      begin
        worst = crb_head_pkg::magnitude(sector.phase_error[n] - settled);
      end
    end
    offset = $rtoi($floor(settled - sector.centre + 0.5));
    last_wrong = -1;
    data_errors = 0;
    foreach (lock_decisions[b]) begin
      for (int lane = 0; lane < 8; lane++) begin
        int symbol;
        symbol = 8 * b + lane - sector.eq_delay + offset;
        if (symbol >= 0 && symbol < sector.bits.size()
            && lock_decisions[b][lane] !== sector.bits[symbol]) begin
          if (symbol < sector.preamble) last_wrong = symbol;
          else data_errors++;
        end
      end
    end
    locked = worst <= sector.tolerance && last_wrong + 1 <= sector.lock_from
        && lock_decisions.size() == sector.beats;
    $display(
        "LOCK %s: start %.3f UI, %.0f ppm, settled %.3f UI, worst excursion %.3f UI after symbol %0d, first correct symbol %0d, data-field tentative errors %0d, %0d of %0d beats: %s",
        sector.name, sector.phase, sector.ppm, settled, worst, sector.lock_from, last_wrong + 1,
        data_errors, lock_decisions.size(), sector.beats, locked ? "LOCKED" : "NOT LOCKED");
    lock_runs++;
    if (!locked) lock_failures++;
    if (worst > lock_worst_excursion) lock_worst_excursion = worst;
    if (last_wrong + 1 > lock_latest_correct) lock_latest_correct = last_wrong + 1;
  endfunction

  // Mean squared detector error over a window of samples, in squared
  // equalized units.
  function automatic void check_mse(crb_head_pkg::head_sector sector);
    real sum;
    int count;
    sum = 0.0;
    count = 0;
    foreach (lock_errors_seen[b]) begin
      for (int lane = 0; lane < 8; lane++) begin
        int sample;
        int error;
        sample = 8 * b + lane;
        error = int'($signed(lock_errors_seen[b][9*lane+:9]));
        if (sample >= sector.mse_from && sample < sector.mse_to) begin
          sum += real'(error * error);
          count++;
        end
      end
    end
    if (count == 0) begin
      $display("[%0t] MSE %s: no sample in the window", $time, sector.name);
      loop_failures++;
      return;
    end
    $display("MSE %s: samples %0d to %0d, mean squared error %.2f, limit %.2f: %s", sector.name,
             sector.mse_from, sector.mse_to - 1, sum / count, sector.mse_limit,
             sum / count <= sector.mse_limit ? "PASS" : "FAIL");
    if (sum / count > sector.mse_limit) loop_failures++;
  endfunction

  // Mean detector error over each window from drift_from to the end of the
  // sector, and the RMS of those means.
  function automatic void check_drift(crb_head_pkg::head_sector sector);
    real sum;
    real squares;
    int windows;
    int samples;
    squares = 0.0;
    windows = 0;
    for (int first = sector.drift_from; first + sector.drift_window <= 8 * lock_errors_seen.size();
         first += sector.drift_window) begin
      sum = 0.0;
      samples = 0;
      for (int n = first; n < first + sector.drift_window; n++) begin
        sum += real'($signed(lock_errors_seen[n/8][9*(n%8)+:9]));
        samples++;
      end
      squares += (sum / samples) * (sum / samples);
      windows++;
    end
    if (windows == 0) begin
      $display("[%0t] DRIFT %s: no whole window", $time, sector.name);
      loop_failures++;
      return;
    end
    $display("DRIFT %s: %0d windows of %0d samples from %0d, RMS of the window means %.3f, limit %.3f: %s",
             sector.name, windows, sector.drift_window, sector.drift_from,
             $sqrt(squares / windows), sector.drift_limit,
             $sqrt(squares / windows) <= sector.drift_limit ? "PASS" : "FAIL");
    if ($sqrt(squares / windows) > sector.drift_limit) loop_failures++;
  endfunction

  function automatic void check_codes(crb_head_pkg::head_sector sector);
    $display("HEAD %s: %0d beats played, %0d predicted, %0d codes differ", sector.name,
             sector.played.size(), sector.expected.size(), sector.code_mismatches);
    if (sector.code_mismatches != 0 || sector.played.size() != sector.expected.size()) begin
      loop_failures++;
    end
  endfunction

  // Bit-true front end at unity gain and FIR with the given coefficients over
  // the codes of a played sector, against the ideal samples of its bits.
  function automatic real coefficient_mse(crb_head_pkg::head_sector sector,
                                          input int coef[10], input int first, input int last);
    real sum;
    int count;
    sum = 0.0;
    count = 0;
    for (int n = first; n <= last; n++) begin
      longint acc;
      int y;
      real ideal;
      acc = 0;
      for (int k = 0; k < 10; k++) begin
        if (n - k >= 0) begin
          acc += longint'(coef[k]) * 4
              * longint'($signed(sector.played[(n-k)/8][6*((n-k)%8)+:6]));
        end
      end
      acc = (acc + 128) >>> 8;
      y = acc > 127 ? 127 : acc < -128 ? -128 : int'(acc);
      ideal = 0.0;
      for (int j = 0; j < 4; j++) ideal += sector.target[j] * sector.symbol(n - sector.eq_delay - j);
      sum += (y - ideal) * (y - ideal);
      count++;
    end
    return count == 0 ? 0.0 : sum / count;
  endfunction

  initial
    forever begin
      @(negedge clk);
      if (rst_n && fdts_sb[SB_VALID]) begin
        if (fdts_sb[SB_SOS]) begin
          lock_sector = null;
          if (u_head.started.size() != 0) begin
            lock_sector = u_head.started.pop_front();
            lock_decisions.delete();
            lock_errors_seen.delete();
          end
        end
        if (lock_sector != null) begin
          lock_decisions.push_back(fdts_dec);
          lock_errors_seen.push_back(fdts_err);
          if (fdts_sb[SB_EOS]) begin
            if (lock_sector.check_lock) check_lock(lock_sector);
            if (lock_sector.mse_to > lock_sector.mse_from) check_mse(lock_sector);
            if (lock_sector.drift_window > 0) check_drift(lock_sector);
            if (lock_sector.expected.size() != 0) check_codes(lock_sector);
            lock_checked++;
            lock_sector = null;
          end
        end
      end
    end

  // RETIMED TRACE
  // With +retimed_trace, the replay phase accumulator and frequency of every
  // beat of a retimed pass at the front-end output, for offline phase error.
  logic retimed_trace;
  initial retimed_trace = $test$plusargs("retimed_trace");

  initial
    forever begin
      @(negedge clk);
      if (retimed_trace && rst_n && dut.u_tr.tr_retimed_pass_q && dut.u_tr.tr_beat) begin
        $display("RETIMED TRACE beat %0d accumulator %0d frequency %0d tracking %0b", dut.u_tr.tr_beat_index,
                 dut.u_tr.tr_itp_acc_q, $signed(dut.u_tr.tr_freq_q), dut.u_tr.tr_tracking_q);
      end
    end

  // COMMIT TIMING
  // The clock in which COMMIT_PENDING falls and the clock in which the
  // gate of a sector is first sampled high are both recorded. Both are
  // seen on the falling edge after that clock, where cycle already counts
  // it, because the head model drives the gate with a nonblocking update.
  logic commit_pending;
  logic drained;
  assign commit_pending = dut.u_regs.regs_commit_pending;
  assign drained = dut.u_frc.frc_drained;

  longint unsigned commit_cycle;
  longint unsigned rise_cycle;
  longint unsigned high_cycle;  // last clock that sampled the gate high
  longint unsigned drain_offset;  // first drained clock after high_cycle
  logic previous_pending;
  logic previous_drained;
  logic verbose;
  logic previous_gate;

  initial begin
    commit_cycle = 0;
    rise_cycle = 0;
    high_cycle = 0;
    drain_offset = 0;
    previous_pending = 1'b0;
    previous_gate = 1'b0;
    previous_drained = 1'b0;
    verbose = $test$plusargs("verbose");
  end

  initial
    forever begin
      @(negedge clk);
      if (verbose && (previous_pending != commit_pending || previous_gate != read_gate)) begin
        $display("[%0t] clock %0d: gate %0b commit pending %0b drained %0b", $time, cycle,
                 read_gate, commit_pending, drained);
      end
      if (previous_pending && !commit_pending) commit_cycle = cycle;
      if (!previous_gate && read_gate) rise_cycle = cycle;
      if (read_gate) high_cycle = cycle;
      if (verbose && previous_drained != drained) begin
        $display("[%0t] clock %0d: drained %0b", $time, cycle, drained);
      end
      if (verbose && dec_valid && (dec_first || dec_last)) begin
        $display("[%0t] clock %0d: decoder first %0b last %0b tag %02h", $time, cycle, dec_first,
                 dec_last, dec_tag);
      end
      previous_drained = drained;
      previous_pending = commit_pending;
      previous_gate = read_gate;
    end

  // RESET
  int unsigned reset_errors;
  initial reset_errors = 0;

  task automatic check_reset_outputs();
    if ({dec_nrz, dec_erasure, dec_valid, dec_first, dec_last, dec_replay, dec_abort, dec_tag}
        !== '0 || phase_word !== '0 || irq !== 1'b0 || pready !== 1'b0 || pslverr !== 1'b0
        || prdata !== '0) begin
      $display("[%0t] RESET: outputs not at reset value: dec %h phase %h irq %b apb %b%b %h",
               $time, {dec_nrz, dec_erasure, dec_valid, dec_first, dec_last, dec_replay, dec_abort,
                       dec_tag}, phase_word, irq, pready, pslverr, prdata);
      reset_errors++;
    end
  endtask

  task automatic apply_reset(input int clocks, input bit hold_gate);
    @(posedge clk);
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
    u_head.flush();
    // A held gate stays high on random codes up to the release edge, so
    // beats queued next keep it high through the release.
    if (hold_gate) repeat (clocks + 2) u_head.push(1'b1, {16'($urandom()), $urandom()});
    u_scoreboard.flush();
    decisions.delete();
    fdts_checking = 1'b0;
    lock_sector = null;
    #1;
    check_reset_outputs();
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check_reset_outputs();
    @(posedge clk);
    #1;
    check_reset_outputs();
    @(posedge clk);
  endtask

  // COMMAND INTERPRETER
  string test_name;
  string stim_path;
  longint unsigned budget;
  int unsigned kind_failures[string];  // failed checks by kind
  int stim;

  task automatic fail_kind(input string kind, input string text);
    $display("[%0t] CHECK %s: %s", $time, kind, text);
    kind_failures[kind]++;
  endtask

  task automatic fail_command(input string text);
    fail_kind("checks", text);
  endtask

  task automatic wait_until_empty(input string what, input longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((what == "beats" ? u_head.pending() : what == "decoder" ?
            u_scoreboard.pending() : 32'(decisions.size())) != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail_command($sformatf("%s still pending after %0d clocks", what, limit));
        return;
      end
    end
  endtask

  task automatic run_command(input string line);
    string op;
    // Fields are parsed at full width and each command slices its own.
    /* verilator lint_off UNUSEDSIGNAL */
    longint unsigned a, b, c, d;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [31:0] data;
    logic error;
    // Every number is hex. $sscanf stops at the end of a short line, and the
    // fields it did not reach are left at zero.
    op = "";
    {a, b, c, d} = '0;
    void'($sscanf(line, "%s %h %h %h %h", op, a, b, c, d));
    if (op.len() == 0 || op[0] == "#") return;
    case (op)
      "BUDGET": budget = a;
      "NOTE": $display("[%0t] %s", $time, line);
      "B": u_head.push(a[0], b[47:0]);
      "I": repeat (int'(a)) u_head.push(1'b0, {16'($urandom()), $urandom()});
      "WQ": begin
        wait_until_empty("beats", 1_000_000);
        @(posedge clk);
      end
      "C": repeat (int'(a)) @(posedge clk);
      "W": u_apb.write(a[11:0], b[31:0], c[3:0], 1'b0);
      "WE": u_apb.write(a[11:0], b[31:0], c[3:0], 1'b1);
      "R": u_apb.read_expect(a[11:0], b[31:0], c[31:0]);
      "RE": u_apb.read_error(a[11:0]);
      "P": begin
        longint unsigned start;
        start = cycle;
        forever begin
          u_apb.read(a[11:0], data, error);
          if (error) fail_command($sformatf("poll 0x%03h answered pslverr", a[11:0]));
          if (error || (data & c[31:0]) == (b[31:0] & c[31:0])) break;
          if (cycle - start > d) begin
            fail_command(
                $sformatf(
                "poll 0x%03h = 0x%08h, wanted 0x%08h under 0x%08h", a[11:0], data, b[31:0], c[31:0]
                ));
            break;
          end
        end
      end
      "E": u_scoreboard.push(a[7:0], b[7:0], c[4:0], d[7:0]);
      "WD": wait_until_empty("decoder", a);
      "T": decisions.push_back('{value: a[7:0], mask: b[7:0]});
      "WT": wait_until_empty("decisions", a);
      "PW": begin
        if (phase_word !== a[6:0]) begin
          fail_command($sformatf("phase word is 0x%02h, expected 0x%02h", phase_word, a[6:0]));
        end
      end
      "IRQ": if (irq !== a[0]) fail_command($sformatf("irq is %0b, expected %0b", irq, a[0]));
      "RST": apply_reset(int'(a), 1'b0);
      "RSTH": apply_reset(int'(a), 1'b1);
      "WV": begin
        longint unsigned start;
        start = cycle;
        while (!(dec_valid && rst_n)) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_command("no decoder beat came");
            break;
          end
        end
      end
      // Beats queued right after WDRAIN are sampled in the first drained
      // clock, whose distance from the last gate-high clock is kept.
      "WDRAIN": begin
        longint unsigned start;
        start = cycle;
        forever begin
          @(posedge clk);
          #1;
          if (drained) break;
          if (cycle - start > a) begin
            fail_command("the data path never drained");
            break;
          end
        end
        drain_offset = cycle + 1 - high_cycle;
        $display("[%0t] first drained clock %0d clocks after the last gate-high clock", $time,
                 drain_offset);
      end
      // Beats queued right after WOFF n are sampled n clocks before the
      // first drained clock that WDRAIN measured on a sector of the same
      // length.
      "WOFF": begin
        longint unsigned target;
        target = high_cycle + drain_offset - a;
        if (drain_offset == 0 || cycle >= target) begin
          fail_command("WOFF without a measured offset, or too late");
        end
        forever begin
          @(posedge clk);
          #1;
          if (cycle + 1 >= target) break;
        end
      end
      "CHKAFTER": begin
        if (commit_cycle <= rise_cycle) begin
          fail_command(
              $sformatf(
              "commit in clock %0d, not after the gate rise in clock %0d", commit_cycle, rise_cycle
              ));
        end
      end
      "CHKCOMMIT": begin
        if (commit_cycle != rise_cycle) begin
          fail_command(
              $sformatf(
              "commit in clock %0d, gate first sampled high in clock %0d", commit_cycle, rise_cycle
              ));
        end
      end
      // Modelled sectors: HN opens one, HC sets a channel or check value, HB
      // adds written bits, HE adds an event, HS plays it. WL waits until the
      // detector has passed the end of every modelled sector played so far.
      "HN": begin
        string name;
        void'($sscanf(line, "%s %s", op, name));
        u_head.open_sector(name);
      end
      "HC": begin
        string key;
        real value;
        key = "";
        value = 0.0;
        if ($sscanf(line, "%s %s %f", op, key, value) != 3 || !u_head.set_channel(key, value)) begin
          fail_command($sformatf("bad channel setting '%s'", line));
        end
      end
      "HB": begin
        logic [255:0] chunk;
        int count;
        if ($sscanf(line, "%s %d %h", op, count, chunk) != 3 || !u_head.add_bits(count, chunk)) begin
          fail_command($sformatf("bad bits '%s'", line));
        end
      end
      "HE": begin
        int kind, first, last;
        real value_a, value_b;
        if ($sscanf(line, "%s %d %d %d %f %f", op, kind, first, last, value_a, value_b) != 6
            || !u_head.add_event(kind, first, last, value_a, value_b)) begin
          fail_command($sformatf("bad event '%s'", line));
        end
      end
      "HS": if (!u_head.play_sector()) fail_command("HS without an open sector and its bits");
      "HX": if (!u_head.expect_codes(a[47:0], b[7:0])) fail_command("HX without an open sector");
      // LMSMSE first last limit reads the live coefficients and applies them
      // to the last modelled sector's codes over samples first to last.
      "LMSMSE": begin
        int first, last;
        real limit;
        real mse;
        int coef[10];
        if ($sscanf(line, "%s %d %d %f", op, first, last, limit) != 4 || u_head.sectors.size() == 0) begin
          fail_command($sformatf("bad check '%s'", line));
        end else begin
          for (int k = 0; k < 10; k++) begin
            u_apb.read(12'h080 + 12'(4 * k), data, error);
            coef[k] = int'($signed(data[9:0]));
          end
          mse = coefficient_mse(u_head.sectors[u_head.sectors.size()-1], coef, first, last);
          $display("LMS: coefficients %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, mean squared error %.3f over samples %0d to %0d, limit %.3f: %s",
                   coef[0], coef[1], coef[2], coef[3], coef[4], coef[5], coef[6], coef[7], coef[8],
                   coef[9], mse, first, last, limit, mse <= limit ? "PASS" : "FAIL");
          if (mse > limit) loop_failures++;
        end
      end
      // WB n waits until beat n of the last modelled sector has been driven.
      // RS reads a register into a snapshot, RSAME reads it again and expects
      // the snapshot value, and RDIFF expects another value.
      "WB": begin
        longint unsigned start;
        start = cycle;
        while (!(u_head.driven_sector == u_head.sectors.size() - 1
                 && u_head.driven_index >= int'(a))) begin
          @(posedge clk);
          if (cycle - start > b) begin
            fail_command($sformatf("beat %0d of the last modelled sector never came", a));
            break;
          end
        end
      end
      // RRANGE addr low high mask reads a field and expects it within
      // [low, high]. RRANGES takes the field as signed, its width that of the
      // mask.
      "RRANGE", "RRANGES": begin
        longint value, low, high;
        int width;
        u_apb.read(a[11:0], data, error);
        width = $clog2(d[31:0] + 1);
        value = longint'({32'h0, data & d[31:0]});
        low = longint'(b[31:0]);
        high = longint'(c[31:0]);
        if (op == "RRANGES") begin
          if (value >= (64'sd1 <<< (width - 1))) value -= 64'sd1 <<< width;
          if (low >= (64'sd1 <<< (width - 1))) low -= 64'sd1 <<< width;
          if (high >= (64'sd1 <<< (width - 1))) high -= 64'sd1 <<< width;
        end
        $display("[%0t] register 0x%03h field %0d, expected %0d to %0d", $time, a[11:0], value, low,
                 high);
        if (error || value < low || value > high) begin
          fail_command($sformatf("register 0x%03h field %0d outside %0d to %0d", a[11:0], value,
                                 low, high));
        end
      end
      "RS": begin
        u_apb.read(a[11:0], data, error);
        if (error) fail_command($sformatf("snapshot read 0x%03h answered pslverr", a[11:0]));
        snapshot[int'(a[11:0])] = data;
      end
      "RDIFF": begin
        u_apb.read(a[11:0], data, error);
        if (error || !snapshot.exists(int'(a[11:0])) || data === snapshot[int'(a[11:0])]) begin
          fail_command($sformatf("register 0x%03h did not move from 0x%08h", a[11:0], data));
        end
      end
      "RSAME": begin
        u_apb.read(a[11:0], data, error);
        if (error || !snapshot.exists(int'(a[11:0])) || data !== snapshot[int'(a[11:0])]) begin
          fail_command($sformatf("register 0x%03h moved from 0x%08h to 0x%08h while frozen",
                                 a[11:0], snapshot.exists(int'(a[11:0])) ? snapshot[int'(a[11:0])] : 0, data));
        end
      end
      "WL": begin
        longint unsigned start;
        start = cycle;
        while (lock_checked < u_head.sectors.size()) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_command($sformatf("%0d modelled sectors never left the detector",
                                   u_head.sectors.size() - lock_checked));
            break;
          end
        end
      end
      "END": ;
      default: begin
        logic known;
        run_retry_command(op, a, b, c, d, known);
        if (!known) run_live_command(op, a, known);
        if (!known) run_adapt_command(op, line, known);
        if (!known) run_timed_read_command(op, line, known);
        if (!known) fail_command($sformatf("unknown command '%s'", op));
      end
    endcase
  endtask

  // RETRY COMMANDS
  // Sectors are watched where they enter the front end (frc_sb) and where
  // they leave it (sfe_sb). Clocks are counted as the commit monitor counts
  // them, on the falling edge after the clock.
  localparam int SB_REPLAY = 3;
  localparam int SB_LATE = 13;

  logic [13:0] retry_frc_sb;
  logic [13:0] retry_sfe_sb;
  logic [63:0] retry_sfe_data;
  logic retry_replaying;
  logic [63:0] retry_rpl_data;
  logic [7:0] retry_rpl_fullscale;
  assign retry_frc_sb = dut.frc_sb;
  assign retry_rpl_data = dut.frc_rpl_data;
  assign retry_rpl_fullscale = dut.frc_rpl_fullscale;
  assign retry_sfe_sb = dut.sfe_sb;
  assign retry_sfe_data = dut.sfe_data;
  assign retry_replaying = dut.frc_replaying;

  longint unsigned retry_live_sos;  // front-end input clocks of the latest sectors
  longint unsigned retry_replay_sos;
  longint unsigned retry_replay_eos;
  longint unsigned retry_replay_first;  // first clock of the latest Replaying
  longint unsigned retry_gate_rise;
  longint signed retry_latency;  // gate sample to front-end input, live
  int unsigned retry_replay_starts;
  int unsigned retry_gap_errors;
  int unsigned retry_aborts_armed;
  logic retry_replay_blank;  // latest pass entered as one beat of zero codes, no full scale
  logic retry_previous_replaying;
  logic retry_previous_gate;
  longint unsigned retry_previous_eos;
  logic [63:0] retry_live_beats[$];
  logic [63:0] retry_replay_beats[$];
  logic [63:0] retry_sector_beats[$];

  initial begin
    retry_live_sos = 0;
    retry_replay_sos = 0;
    retry_replay_eos = 0;
    retry_replay_first = 0;
    retry_gate_rise = 0;
    retry_latency = -1;
    retry_replay_starts = 0;
    retry_gap_errors = 0;
    retry_aborts_armed = 0;
    retry_replay_blank = 1'b0;
    retry_previous_replaying = 1'b0;
    retry_previous_gate = 1'b0;
    retry_previous_eos = 0;
  end

  // Front-end input: sector clocks and the minimum gap
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        retry_previous_eos = 0;
        retry_previous_replaying = 1'b0;
        retry_sector_beats.delete();
        continue;
      end
      if (!retry_previous_gate && read_gate) retry_gate_rise = cycle;
      retry_previous_gate = read_gate;
      if (retry_replaying && !retry_previous_replaying) retry_replay_first = cycle;
      retry_previous_replaying = retry_replaying;
      if (retry_frc_sb[SB_VALID] && retry_frc_sb[SB_SOS]) begin
        if (retry_previous_eos != 0 && cycle - retry_previous_eos < 8) begin
          $display("[%0t] RETRY: sector starts %0d clocks after the last one ended", $time,
                   cycle - retry_previous_eos);
          retry_gap_errors++;
        end
        if (retry_frc_sb[SB_REPLAY]) begin
          retry_replay_sos = cycle;
          retry_replay_starts++;
          retry_replay_blank = retry_frc_sb[SB_EOS] && retry_rpl_data == '0
              && retry_rpl_fullscale == '0;
        end else begin
          retry_live_sos = cycle;
          if (!retry_frc_sb[SB_LATE] && retry_gate_rise != 0)
            retry_latency = cycle - retry_gate_rise;
        end
      end
      if (retry_frc_sb[SB_VALID] && retry_frc_sb[SB_EOS]) begin
        retry_previous_eos = cycle;
        if (retry_frc_sb[SB_REPLAY]) retry_replay_eos = cycle;
      end
    end

  // Front-end output: samples of the latest live and replayed sector
  initial
    forever begin
      @(negedge clk);
      if (rst_n && retry_sfe_sb[SB_VALID]) begin
        if (retry_sfe_sb[SB_SOS]) retry_sector_beats.delete();
        retry_sector_beats.push_back(retry_sfe_data);
        if (retry_sfe_sb[SB_EOS]) begin
          if (retry_sfe_sb[SB_REPLAY]) retry_replay_beats = retry_sector_beats;
          else retry_live_beats = retry_sector_beats;
        end
      end
    end

  logic [27:0] retry_flexible[$];  // nrz, care, flags, tag
  logic [27:0] retry_written[$];  // written byte, erasure allowed, flags, tag

  // Aborted passes
  // When an armed abort beat appears, the expected beats left of the aborted
  // pass are dropped and the abort beat is expected in their place, ahead of
  // the beats that follow.
  initial
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && dec_valid && dec_last && dec_abort && retry_aborts_armed != 0) begin
        logic [28:0] rest  [$];
        /* verilator lint_off UNUSEDSIGNAL */
        logic [28:0] entry;
        /* verilator lint_on UNUSEDSIGNAL */
        logic [ 7:0] tag;
        rest.delete();
        retry_aborts_armed--;
        tag = dec_tag;
        // A pass counted against the written data drops its XW entries instead
        if (u_scoreboard.expected.size() == 0) begin
          while (retry_written.size() != 0) begin
            entry = {1'b0, retry_written.pop_front()};
            tag   = entry[7:0];
            if (entry[9]) break;
          end
        end
        forever begin
          if (u_scoreboard.expected.size() == 0) break;
          entry = u_scoreboard.expected.pop_front();
          tag   = entry[7:0];
          if (entry[10]) break;
        end
        while (u_scoreboard.expected.size() != 0) rest.push_back(u_scoreboard.expected.pop_front());
        u_scoreboard.push(8'h00, 8'hFF, 5'b01110, tag);
        foreach (rest[k]) begin
          u_scoreboard.push(rest[k][27:20], rest[k][19:12], {
                            rest[k][28], rest[k][8], rest[k][9], rest[k][10], rest[k][11]},
                            rest[k][7:0]);
        end
      end
    end

  // Decoder beats with don't-care lanes
  // An XE entry is used for the next decoder beat when the scoreboard has
  // nothing queued. Lanes outside its care mask, and the erasure flags, take
  // the value seen, and the scoreboard then compares the rest.

  initial
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && dec_valid && u_scoreboard.expected.size() == 0 && retry_flexible.size() != 0)
      begin
        logic [27:0] entry;
        entry = retry_flexible.pop_front();
        u_scoreboard.push((entry[27:20] & entry[19:12]) | (dec_nrz & ~entry[19:12]), dec_erasure,
                          {1'b0, entry[11:8]}, entry[7:0]);
      end
      if (!rst_n) retry_flexible.delete();
    end

  // Decoder beats against the written data
  // An XW entry is used like an XE entry with no lane judged by the
  // scoreboard. Instead its written byte is compared here, and wrong bits and
  // erasures are counted apart from the scoreboard: wrong bits not erased,
  // wrong bits erased, wrong bits outside the lanes of the defect (where an
  // erasure is allowed), and erased bits outside those lanes.
  int unsigned retry_wrong_clear;
  int unsigned retry_wrong_erased;
  int unsigned retry_erased_outside;
  int unsigned retry_erased;
  int unsigned retry_wrong_outside;
  logic [15:0] retry_written_log[$];  // wrong and erased lanes of each XW beat

  initial begin
    retry_wrong_outside = 0;
    retry_wrong_clear = 0;
    retry_wrong_erased = 0;
    retry_erased_outside = 0;
    retry_erased = 0;
  end

  initial
    forever begin
      @(posedge clk);
      #1;
      if (rst_n && dec_valid && u_scoreboard.expected.size() == 0 && retry_flexible.size() == 0
          && retry_written.size() != 0) begin
        logic [27:0] entry;
        logic [7:0] wrong;
        entry = retry_written.pop_front();
        wrong = dec_nrz ^ entry[27:20];
        retry_wrong_clear += $countones(wrong & ~dec_erasure);
        retry_wrong_erased += $countones(wrong & dec_erasure);
        retry_erased_outside += $countones(dec_erasure & ~entry[19:12]);
        retry_erased += $countones(dec_erasure);
        retry_wrong_outside += $countones(wrong & ~entry[19:12]);
        retry_written_log.push_back({wrong, dec_erasure});
        u_scoreboard.push(dec_nrz, dec_erasure, {1'b0, entry[11:8]}, entry[7:0]);
      end
      if (!rst_n) retry_written.delete();
    end

  // Recovery after an asperity
  // Each live modelled sector from the armed index on is judged from 64
  // symbols after its asperity ends: the sampling phase within its tolerance
  // of the settled value, and the tentative decisions right.
  localparam int RECOVERY_SYMBOLS = 64;
  int retry_model_index;
  int unsigned retry_recovery_runs;
  int unsigned retry_recovery_failures;
  crb_head_pkg::head_sector retry_model;
  logic [7:0] retry_model_decisions[$];

  initial begin
    retry_model_index = -1;
    retry_recovery_runs = 0;
    retry_recovery_failures = 0;
    retry_model = null;
  end

  function automatic void retry_check_recovery(crb_head_pkg::head_sector sector);
    int ta_first;
    int from;
    real settled;
    real worst;
    int count;
    int offset;
    int errors;
    bit recovered;
    ta_first = -1;
    foreach (sector.event_kind[e]) if (sector.event_kind[e] == 2) ta_first = sector.event_first[e];
    if (ta_first < 0 || sector.ta_end < 0) begin
      $display("[%0t] RECOVERY %s: no asperity that ends in the sector", $time, sector.name);
      retry_recovery_failures++;
      return;
    end
    from = sector.ta_end + RECOVERY_SYMBOLS;
    settled = 0.0;
    count = 0;
    foreach (sector.phase_error[n]) begin
      if (n >= sector.lock_from && (n < ta_first || n >= from)) begin
        settled += sector.phase_error[n];
        count++;
      end
    end
    settled = count != 0 ? settled / count : 0.0;
    worst = 0.0;
    foreach (sector.phase_error[n]) begin
      if (n >= from && crb_head_pkg::magnitude(sector.phase_error[n] - settled) > worst) begin
        worst = crb_head_pkg::magnitude(sector.phase_error[n] - settled);
      end
    end
    offset = $rtoi($floor(settled - sector.centre + 0.5));
    errors = 0;
    foreach (retry_model_decisions[b]) begin
      for (int lane = 0; lane < 8; lane++) begin
        int symbol;
        symbol = 8 * b + lane - sector.eq_delay + offset;
        if (symbol >= from && symbol < sector.bits.size()
            && retry_model_decisions[b][lane] !== sector.bits[symbol]) begin
          errors++;
        end
      end
    end
    recovered = worst <= sector.tolerance && errors == 0 && from < sector.bits.size()
        && retry_model_decisions.size() == sector.beats;
    $display(
        "RECOVERY %s: asperity from symbol %0d ends at %0d, checked from %0d: worst excursion %.3f UI, tentative errors %0d: %s",
        sector.name, ta_first, sector.ta_end, from, worst, errors,
        recovered ? "RECOVERED" : "NOT RECOVERED");
    retry_recovery_runs++;
    if (!recovered) retry_recovery_failures++;
  endfunction

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) retry_model = null;
      else if (fdts_sb[SB_VALID] && !fdts_sb[SB_REPLAY]) begin
        if (fdts_sb[SB_SOS]) begin
          retry_model = null;
          if (retry_model_index >= 0 && retry_model_index < int'(u_head.sectors.size())) begin
            retry_model = u_head.sectors[retry_model_index];
            retry_model_index++;
            retry_model_decisions.delete();
          end
        end
        if (retry_model != null) begin
          retry_model_decisions.push_back(fdts_dec);
          if (fdts_sb[SB_EOS]) begin
            retry_check_recovery(retry_model);
            retry_model = null;
          end
        end
      end
    end

  // Lock of a replay pass
  // Both halves of the lock rule are applied to the next replay pass after
  // XRPLLOCK, from the lock symbol of the latest modelled sector to the end
  // of the pass. The preamble decisions are compared at the symbol offset
  // that fits them best. The phase of a replayed sample is rebuilt from the
  // interpolator's ports by its phase, slip and de-rotation rules: lane l of
  // beat m is read at captured position b[m] + l + (phi[m] >> 2) / 32, and
  // the head model's record of the captured sector gives the written instant
  // of that position. The captured sector is found by its codes, because a
  // test may judge the pass against another sector with the same preamble.
  localparam int RETRY_PHASE_LEAD = 3;  // clocks from h[m] to beat m on itp_data
  localparam int RETRY_DEROT_SLEW = 16;
  localparam int RETRY_SLOPE_SPAN = 64;  // samples that set the slope past the record

  crb_head_pkg::head_sector retry_lock_sector;
  logic retry_lock_armed;
  logic retry_lock_collect;
  int retry_lock_result;  // -1 none, else RETRY_DECISIONS_WRONG | RETRY_PHASE_OFF
  localparam int RETRY_DECISIONS_WRONG = 1;
  localparam int RETRY_PHASE_OFF = 2;
  logic [7:0] retry_lock_decisions[$];
  int unsigned retry_lock_runs;
  int unsigned retry_lock_failures;
  real retry_lock_worst;

  logic retry_pass_start;
  logic retry_pass_abort;
  logic retry_pass_retimed;
  logic retry_raw_take;
  logic [12:0] retry_raw_beat;
  logic [15:0] retry_raw_live;
  logic [47:0] retry_raw_data;
  logic [12:0] retry_slew_beat;
  logic [15:0] retry_slew_live;
  logic [12:0] retry_sect_beats;
  logic retry_itp_valid;
  logic retry_itp_eos;
  logic [6:0] retry_itp_phase;
  assign retry_pass_start = dut.frc_pass_start;
  assign retry_pass_abort = dut.frc_pass_abort;
  assign retry_pass_retimed = dut.frc_pass_retimed;
  assign retry_raw_take = dut.frc_raw_valid && dut.itp_raw_ready;
  assign retry_raw_beat = dut.frc_raw_beat;
  assign retry_raw_live = dut.frc_raw_live;
  assign retry_raw_data = dut.frc_raw_data;
  assign retry_slew_beat = dut.frc_slew_beat;
  assign retry_slew_live = dut.frc_slew_live;
  assign retry_sect_beats = dut.frc_sect_beats;
  assign retry_itp_valid = dut.itp_valid;
  assign retry_itp_eos = dut.itp_eos;
  assign retry_itp_phase = dut.u_tr.tr_itp_phase;

  logic retry_phase_open;
  logic retry_phase_done;  // the latest pass reached itp_eos
  logic retry_phase_retimed;
  int retry_phase_slew_beat;
  logic [15:0] retry_phase_slew_live;
  int retry_phase_sect_beats;
  logic [15:0] retry_phase_live[int];  // offered live record by captured beat
  logic [47:0] retry_phase_codes[int];
  logic [6:0] retry_phase_h[$];  // h[m] of every output beat
  logic [6:0] retry_itp_history[RETRY_PHASE_LEAD];
  real retry_phase_symbols[$];

  initial begin
    retry_lock_sector = null;
    retry_lock_armed = 1'b0;
    retry_lock_collect = 1'b0;
    retry_lock_result = -1;
    retry_lock_runs = 0;
    retry_lock_failures = 0;
    retry_lock_worst = 0.0;
    retry_phase_open = 1'b0;
    retry_phase_done = 1'b0;
    retry_phase_retimed = 1'b0;
    retry_phase_slew_beat = 0;
    retry_phase_slew_live = '0;
    retry_phase_sect_beats = 0;
    for (int k = 0; k < RETRY_PHASE_LEAD; k++) retry_itp_history[k] = '0;
  end

  // Interpolator side of every pass
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        retry_phase_open = 1'b0;
        retry_phase_done = 1'b0;
        for (int k = 0; k < RETRY_PHASE_LEAD; k++) retry_itp_history[k] = '0;
        continue;
      end
      if (retry_pass_start) begin
        retry_phase_open = 1'b1;
        retry_phase_done = 1'b0;
        retry_phase_retimed = retry_pass_retimed;
        retry_phase_slew_beat = int'(retry_slew_beat);
        retry_phase_slew_live = retry_slew_live;
        retry_phase_sect_beats = int'(retry_sect_beats);
        retry_phase_live.delete();
        retry_phase_codes.delete();
        retry_phase_h.delete();
      end else if (retry_pass_abort) begin
        retry_phase_open = 1'b0;
      end
      if (retry_phase_open && retry_raw_take) begin
        retry_phase_live[int'(retry_raw_beat)] = retry_raw_live;
        retry_phase_codes[int'(retry_raw_beat)] = retry_raw_data;
      end
      if (retry_phase_open && retry_itp_valid) begin
        retry_phase_h.push_back(retry_itp_history[RETRY_PHASE_LEAD-1]);
        if (retry_itp_eos) begin
          retry_phase_open = 1'b0;
          retry_phase_done = 1'b1;
        end
      end
      for (int k = RETRY_PHASE_LEAD - 1; k > 0; k--) retry_itp_history[k] = retry_itp_history[k-1];
      retry_itp_history[0] = retry_itp_phase;
    end

  // Latest modelled sector whose played codes are the captured sector beats
  function automatic crb_head_pkg::head_sector retry_captured_sector();
    for (int i = int'(u_head.sectors.size()) - 1; i >= 0; i--) begin
      crb_head_pkg::head_sector candidate;
      bit same;
      candidate = u_head.sectors[i];
      same = retry_phase_sect_beats > 0 && int'(candidate.played.size()) >= retry_phase_sect_beats;
      for (int k = 0; k < retry_phase_sect_beats && same; k++) begin
        same = retry_phase_codes.exists(k) && candidate.played[k] === retry_phase_codes[k];
      end
      if (same) return candidate;
    end
    return null;
  endfunction

  // Phase error of a captured position, linear between samples of the head
  // record and along its last slope past the end
  function automatic real retry_error_at(crb_head_pkg::head_sector sector, real position);
    int last;
    int index;
    last = int'(sector.phase_error.size()) - 1;
    if (position >= real'(last)) begin
      int from;
      from = last > RETRY_SLOPE_SPAN ? last - RETRY_SLOPE_SPAN : 0;
      if (from == last) return sector.phase_error[last];
      return sector.phase_error[last] + (position - real'(last))
          * (sector.phase_error[last] - sector.phase_error[from]) / real'(last - from);
    end
    if (position <= 0.0) return sector.phase_error[0];
    index = $rtoi($floor(position));
    return sector.phase_error[index]
        + (position - real'(index)) * (sector.phase_error[index+1] - sector.phase_error[index]);
  endfunction

  // Phase of every replayed symbol, with the count of positions past the
  // head record and of de-rotation targets whose beat was never offered
  function automatic void retry_phase_derive(crb_head_pkg::head_sector sector, output int beyond,
                                             output int missing);
    logic [15:0] derotation;
    logic [6:0] previous;
    int slip;
    int base[$];
    int last;
    retry_phase_symbols.delete();
    derotation = '0;
    previous = '0;
    slip = 0;
    beyond = 0;
    missing = 0;
    last = int'(sector.phase_error.size()) - 1;
    foreach (retry_phase_h[m]) begin
      logic [6:0] phi;
      real fraction;
      phi = '0;
      if (retry_phase_retimed) begin
        logic [15:0] target;
        int move;
        target = '0;
        if (m >= 2) begin
          int q;
          q = (base[m-2] >>> 3) + 1;
          if (q >= retry_phase_slew_beat) begin
            if (retry_phase_live.exists(q)) target = retry_phase_live[q] - retry_phase_slew_live;
            else missing++;
          end
        end
        move = int'($signed(target - derotation));
        if (move > RETRY_DEROT_SLEW) move = RETRY_DEROT_SLEW;
        if (move < -RETRY_DEROT_SLEW) move = -RETRY_DEROT_SLEW;
        derotation = derotation + 16'(move);
        phi = retry_phase_h[m] - derotation[6:0];
        if (m >= 1) begin
          int delta;
          delta = ((int'(phi) - int'(previous) + 64 + 128) % 128) - 64;
          if (int'(previous) + delta >= 128) slip++;
          else if (int'(previous) + delta < 0) slip--;
        end
      end
      base.push_back(8 * m + slip);
      fraction = real'(phi >> 2) / 32.0;
      for (int lane = 0; lane < 8; lane++) begin
        real position;
        position = real'(8 * m + slip + lane) + fraction;
        if (position > real'(last)) beyond++;
        retry_phase_symbols.push_back(real'(slip) + fraction + retry_error_at(sector, position));
      end
      previous = phi;
    end
  endfunction

  function automatic bit retry_replay_phase(crb_head_pkg::head_sector sector, int beats);
    crb_head_pkg::head_sector captured;
    real settled;
    real worst;
    int worst_symbol;
    int count;
    int beyond;
    int missing;
    if (!retry_phase_done || int'(retry_phase_h.size()) != beats) begin
      $display("[%0t] REPLAY PHASE %s: %0d beats judged, the interpolator's last complete pass has %0d",
               $time, sector.name, beats, retry_phase_done ? retry_phase_h.size() : 0);
      return 1'b0;
    end
    captured = retry_captured_sector();
    if (captured == null) begin
      $display("[%0t] REPLAY PHASE %s: no modelled sector played the %0d captured beats", $time,
               sector.name, retry_phase_sect_beats);
      return 1'b0;
    end
    retry_phase_derive(captured, beyond, missing);
    settled = 0.0;
    count = 0;
    foreach (retry_phase_symbols[n]) begin
      if (n >= sector.lock_from) begin
        settled += retry_phase_symbols[n];
        count++;
      end
    end
    if (count == 0) begin
      $display("[%0t] REPLAY PHASE %s: pass ends before symbol %0d", $time, sector.name,
               sector.lock_from);
      return 1'b0;
    end
    settled = settled / count;
    worst = 0.0;
    worst_symbol = sector.lock_from;
    foreach (retry_phase_symbols[n]) begin
      if ($test$plusargs("lock_trace") && n % 32 == 0) begin
        $display("REPLAY PHASE TRACE %s symbol %0d phase error %.4f UI", sector.name, n,
                 retry_phase_symbols[n]);
      end
      if (n >= sector.lock_from && crb_head_pkg::magnitude(retry_phase_symbols[n] - settled) > worst) begin
        worst = crb_head_pkg::magnitude(retry_phase_symbols[n] - settled);
        worst_symbol = n;
      end
    end
    if (worst > retry_lock_worst) retry_lock_worst = worst;
    $display(
        "[%0t] REPLAY PHASE %s: %s pass of %s, settled %.3f UI, worst excursion %.3f UI from symbol %0d (at %0d), %0d positions past the head record, %0d targets not offered: %s",
        $time, sector.name, string'(retry_phase_retimed ? "retimed" : "held"), captured.name,
        settled, worst, sector.lock_from, worst_symbol, beyond, missing,
        string'((worst <= sector.tolerance && missing == 0) ? "LOCKED" : "NOT LOCKED"));
    return worst <= sector.tolerance && missing == 0;
  endfunction

  function automatic int retry_replay_lock(crb_head_pkg::head_sector sector);
    int best;
    int best_offset;
    bit phase_locked;
    best = -1;
    best_offset = 0;
    for (int offset = -8; offset <= 8; offset++) begin
      int errors;
      int compared;
      errors = 0;
      compared = 0;
      foreach (retry_lock_decisions[b]) begin
        for (int lane = 0; lane < 8; lane++) begin
          int symbol;
          symbol = 8 * b + lane - sector.eq_delay + offset;
          if (symbol >= sector.lock_from && symbol < sector.preamble) begin
            compared++;
            if (retry_lock_decisions[b][lane] !== sector.bits[symbol]) errors++;
          end
        end
      end
      if (compared != 0 && (best < 0 || errors < best)) begin
        best = errors;
        best_offset = offset;
      end
    end

    // A preamble that ends at the lock symbol leaves the phase half alone.
    if (sector.preamble <= sector.lock_from && retry_lock_decisions.size() != 0) best = 0;
    $display("[%0t] REPLAY LOCK %s: %0d preamble decision errors from symbol %0d at offset %0d",
             $time, sector.name, best, sector.lock_from, best_offset);
    phase_locked = retry_replay_phase(sector, retry_lock_decisions.size());
    retry_lock_runs++;
    if (best != 0 || !phase_locked) retry_lock_failures++;
    return (best != 0 ? RETRY_DECISIONS_WRONG : 0) | (phase_locked ? 0 : RETRY_PHASE_OFF);
  endfunction

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        retry_lock_collect = 1'b0;
      end else if (fdts_sb[SB_VALID] && fdts_sb[SB_REPLAY]) begin
        if (fdts_sb[SB_SOS] && retry_lock_armed) begin
          retry_lock_armed = 1'b0;
          retry_lock_collect = 1'b1;
          retry_lock_decisions.delete();
        end
        if (retry_lock_collect) begin
          retry_lock_decisions.push_back(fdts_dec);
          if (fdts_sb[SB_EOS]) begin
            retry_lock_collect = 1'b0;
            retry_lock_result  = retry_replay_lock(retry_lock_sector);
          end
        end
      end
    end

  // Recorded spans of a live sector
  // In the sectors judged this way only saturation can raise a span, so the
  // spans follow from the played codes by the saturation rule: windows of
  // W beats from beat 0, the fault active on a beat once its window holds C
  // full-scale codes up to that beat or the window before it ended with C.
  // A run that starts within the merge distance after the last span
  // continues it.
  int retry_span_first[$];
  int retry_span_last[$];
  int retry_span_total;

  function automatic void retry_model_spans(crb_head_pkg::head_sector sector, int count,
                                            int window, int distance);
    int in_window;
    int previous;
    bit active;
    bit was_active;
    bit any_span;
    int tail_last;
    retry_span_first.delete();
    retry_span_last.delete();
    retry_span_total = 0;
    if (window == 0) window = 1;
    in_window = 0;
    previous = 0;
    was_active = 1'b0;
    any_span = 1'b0;
    tail_last = 0;
    foreach (sector.played[k]) begin
      if (k % window == 0) begin
        previous  = in_window;
        in_window = 0;
      end
      for (int lane = 0; lane < 8; lane++) begin
        int code;
        code = int'($signed(sector.played[k][lane*6+:6]));
        if (code == -32 || code == 31) in_window++;
      end
      active = count != 0 && (in_window >= count || previous >= count);
      if (active && !was_active && !(any_span && k <= tail_last + distance)) begin
        retry_span_total++;
        if (retry_span_total <= 4) begin
          retry_span_first.push_back(k);
          retry_span_last.push_back(k);
        end
      end
      if (active) begin
        any_span  = 1'b1;
        tail_last = k;
        if (retry_span_total <= 4) retry_span_last[retry_span_last.size()-1] = k;
      end
      was_active = active;
    end
  endfunction

  // Written-symbol instant of a captured sample position, from the head
  // model's record of the live sampling phase
  function automatic real retry_instant(crb_head_pkg::head_sector sector, int position);
    int index;
    index = position;
    if (index < 0) index = 0;
    if (index >= int'(sector.phase_error.size())) index = int'(sector.phase_error.size()) - 1;
    return real'(position) + sector.phase_error[index];
  endfunction

  // Erasures of a replay pass against the recorded spans
  // A replayed beat m is flagged when its captured-beat reach meets span
  // [f, l] with lead L, so its base sample b[m] lies in
  // [8(f - L) - 7, 8l + 7] and its lanes read captured positions up to
  // b[m] + 7 plus a fraction. The guard adds G beats either side, and each
  // beat of a pass consumes at most nine captured samples, so an erased bit
  // was taken from captured positions 8(f - L) - 7 - 9G to 8l + 15 + 9G.
  // The live phase record turns a position into the written instant, a bit
  // is decided from the sample eq_delay symbols after it, and one symbol
  // each way covers the rounding of the settled phase to a symbol.
  task automatic retry_check_spans(input int mark_end, input int count, input int window,
                                   input int lead, input int guard);
    crb_head_pkg::head_sector sector;
    logic [31:0] data;
    logic error;
    int low[$];
    int high[$];
    int outside;
    int erased;
    int first_erased;
    int last_erased;
    int first_wrong;
    int last_wrong;
    int recorded;
    if (u_head.sectors.size() == 0 || retry_written_log.size() == 0) begin
      fail_command("span check with no modelled sector or no logged beats");
      return;
    end
    sector = u_head.sectors[u_head.sectors.size()-1];

    // The merge follows FLT_SPAN_MERGE, read back here as the test left it.
    u_apb.read(12'h220, data, error);
    if (error) fail_command("FLT_SPAN_MERGE read for the span check");
    retry_model_spans(sector, count, window, int'(data[7:0]));
    recorded = retry_span_total > 4 ? 4 : retry_span_total;
    u_apb.read(12'h01C, data, error);
    if (error || int'(data[20:18]) != recorded || data[17] !== (retry_span_total > 4)) begin
      fail_command($sformatf(
                   "BUF_STATUS 0x%08h, the saturation rule gives %0d spans (%0d recorded)",
                   data, retry_span_total, recorded));
    end
    foreach (retry_span_first[i]) begin
      int lower;
      int upper;
      lower = 8 * (retry_span_first[i] - lead) - 7 - 9 * guard;
      upper = 8 * retry_span_last[i] + 15 + 9 * guard;
      low.push_back($rtoi($floor(retry_instant(sector, lower))) - sector.eq_delay - 1);
      high.push_back($rtoi($ceil(retry_instant(sector, upper))) - sector.eq_delay + 1);
      $display("[%0t] SPAN %s: captured beats %0d to %0d, erasures allowed on symbols %0d to %0d",
               $time, sector.name, retry_span_first[i], retry_span_last[i], low[i], high[i]);
    end
    outside = 0;
    erased = 0;
    first_erased = -1;
    last_erased = -1;
    first_wrong = -1;
    last_wrong = -1;
    foreach (retry_written_log[k]) begin
      for (int lane = 0; lane < 8; lane++) begin
        if (retry_written_log[k][8+lane] && !retry_written_log[k][lane]) begin
          if (first_wrong < 0) first_wrong = mark_end + 1 + 8 * k + lane;
          last_wrong = mark_end + 1 + 8 * k + lane;
        end
        if (retry_written_log[k][lane]) begin
          int symbol;
          bit covered;
          symbol = mark_end + 1 + 8 * k + lane;
          covered = 1'b0;
          foreach (low[i]) if (symbol >= low[i] && symbol <= high[i]) covered = 1'b1;
          if (!covered) outside++;
          erased++;
          if (first_erased < 0) first_erased = symbol;
          last_erased = symbol;
        end
      end
    end
    $display("[%0t] SPAN %s: %0d spans by the saturation rule, %0d erased bits on symbols %0d to %0d, %0d outside the spans with lead and guard, unerased wrong bits on symbols %0d to %0d",
             $time, sector.name, retry_span_total, erased, first_erased, last_erased, outside,
             first_wrong, last_wrong);
    if (outside != 0) fail_command($sformatf("%0d erased bits outside the recorded spans", outside));
  endtask

  // Erasures to the end of a sector
  // The run of erased bits that ends with the sector's last bit starts at
  // symbol P. P must lie in [earliest, latest], and with only set no bit
  // before the run may be erased.
  task automatic retry_check_tail(input int mark_end, input int earliest, input int latest,
                                  input bit only);
    int start;
    int ahead;
    int bits;
    bits  = 8 * retry_written_log.size();
    start = bits;
    while (start > 0 && retry_written_log[(start-1)/8][(start-1)%8]) start--;
    ahead = 0;
    for (int n = 0; n < start; n++) if (retry_written_log[n/8][n%8]) ahead++;
    $display("[%0t] TAIL: erased from symbol %0d to the end (%0d bits), %0d erased bits ahead, %0d wrong bits not erased",
             $time, mark_end + 1 + start, bits - start, ahead, retry_wrong_clear);
    if (bits == 0 || start == bits) fail_command("the sector does not end with erased bits");
    else if (mark_end + 1 + start < earliest || mark_end + 1 + start > latest)
      fail_command($sformatf("erasures to the end start at symbol %0d, outside %0d to %0d",
                             mark_end + 1 + start, earliest, latest));
    else if (only && ahead != 0)
      fail_command($sformatf("%0d bits erased ahead of the erasures to the end", ahead));
  endtask

  // Wait until the queued beats are sampled in clock target
  task automatic retry_place(input longint unsigned target);
    if (target <= cycle + 1) begin
      fail_command($sformatf("gate placement for clock %0d comes too late", target));
      return;
    end
    forever begin
      @(posedge clk);
      #1;
      if (cycle + 1 >= target) break;
    end
  endtask

  // Fields are parsed at full width and each command slices its own.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic run_retry_command(input string op, input longint unsigned a,
                                   input longint unsigned b, input longint unsigned c,
                                   input longint unsigned d, output logic known);
  /* verilator lint_on UNUSEDSIGNAL */
    longint unsigned start;
    known = 1'b1;
    start = cycle;
    case (op)
      // XE nrz care flags tag: a decoder beat with don't-care lanes
      "XE": retry_flexible.push_back({a[7:0], b[7:0], c[3:0], d[7:0]});
      // XREC: live modelled sectors played from here on are judged for recovery
      "XREC": retry_model_index = int'(u_head.sectors.size());
      // XW byte allowed flags tag: a decoder beat counted against the written byte
      "XW": retry_written.push_back({a[7:0], b[7:0], c[3:0], d[7:0]});
      // XWCLR: clear the written-data counts
      "XWCLR": begin
        retry_wrong_outside = 0;
        retry_wrong_clear = 0;
        retry_wrong_erased = 0;
        retry_erased_outside = 0;
        retry_erased = 0;
        retry_written_log.delete();
      end
      // XWCHK clear outside wrong: at most clear unerased wrong bits, at most
      // outside erasures outside the allowed lanes, at least wrong wrong bits
      // outside the allowed lanes
      "XWCHK": begin
        if (retry_written.size() != 0) fail_kind("bytes", "XW beats left over");
        $display(
            "[%0t] WRITTEN: %0d wrong bits not erased, %0d wrong and erased, %0d wrong outside the defect, %0d erased, %0d erased outside the defect",
            $time, retry_wrong_clear, retry_wrong_erased, retry_wrong_outside, retry_erased,
            retry_erased_outside);
        if (64'(retry_wrong_clear) > a) begin
          fail_kind("unerased", $sformatf("%0d wrong bits not erased, at most %0d allowed",
                                          retry_wrong_clear, a));
        end
        if (64'(retry_erased_outside) > b) begin
          fail_kind("erased", $sformatf("%0d bits erased outside the allowed lanes, at most %0d",
                                        retry_erased_outside, b));
        end
        if (64'(retry_wrong_outside) < c) begin
          fail_kind("too_few_wrong", $sformatf("%0d wrong bits outside the allowed lanes, at least %0d",
                                               retry_wrong_outside, c));
        end
        if (64'(retry_wrong_clear) > a || 64'(retry_erased_outside) > b
            || 64'(retry_wrong_outside) < c) begin
          int shown;
          shown = 0;
          foreach (retry_written_log[k]) begin
            for (int lane = 0; lane < 8; lane++) begin
              if (retry_written_log[k][8+lane] && shown < REPORT_LIMIT) begin
                $display("[%0t] WRITTEN: data bit %0d of %0d wrong%s", $time, 8 * k + lane,
                         8 * retry_written_log.size(), string'(retry_written_log[k][lane] ? ", erased" : ""));
                shown++;
              end
            end
          end
        end
      end
      // XSPANCHK mark_end sat lead guard: erasures of the pass just checked
      // against the spans of the latest modelled sector (sat is FLT_SAT[15:0])
      "XSPANCHK": retry_check_spans(int'(a), int'(b[7:0]), int'(b[15:8]), int'(c), int'(d));
      // XTAIL mark_end earliest latest only: erasures to the end of the sector
      "XTAIL": retry_check_tail(int'(a), int'(b), int'(c), d[0]);
      // XRDIFFANY addr n: at least one of n registers from addr moved from
      // its snapshot
      "XRDIFFANY": begin
        logic [31:0] data;
        logic error;
        int moved;
        moved = 0;
        for (int k = 0; k < int'(b); k++) begin
          int addr;
          addr = int'(a) + 4 * k;
          u_apb.read(addr[11:0], data, error);
          if (!error && snapshot.exists(addr) && data !== snapshot[addr]) moved++;
        end
        $display("[%0t] %0d of %0d registers from 0x%03h moved", $time, moved, b, a[11:0]);
        if (moved == 0) fail_command($sformatf("no register from 0x%03h moved", a[11:0]));
      end
      // WXW t: until every XW beat has been seen. Beats that never came are
      // dropped, so that they are not counted against a later sector.
      "WXW": begin
        while (retry_written.size() != 0) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_kind("bytes", $sformatf("%0d decoder beats never came", retry_written.size()));
            retry_written.delete();
            break;
          end
        end
      end
      // XRPLLOCK: judge the next replay pass against the latest modelled sector
      "XRPLLOCK": begin
        if (u_head.sectors.size() == 0) begin
          fail_command("XRPLLOCK with no modelled sector");
        end else begin
          retry_lock_sector = u_head.sectors[u_head.sectors.size()-1];
          retry_lock_armed = 1'b1;
          retry_lock_result = -1;
        end
      end
      "XRPLLOCKCHK": begin
        if (retry_lock_result < 0) fail_command("no replay pass was judged by the lock rule");
        if (retry_lock_result > 0 && (retry_lock_result & RETRY_DECISIONS_WRONG) != 0) begin
          fail_kind("replay_decisions", "replay pass decides the preamble wrong after the lock symbol");
        end
        if (retry_lock_result > 0 && (retry_lock_result & RETRY_PHASE_OFF) != 0) begin
          fail_kind("replay_phase", "replay pass sampling phase leaves the lock tolerance");
        end
      end
      // WXE t: until every XE beat has been seen
      "WXE": begin
        while (retry_flexible.size() != 0) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_kind("bytes", $sformatf("%0d decoder beats never came", retry_flexible.size()));
            break;
          end
        end
      end
      // XRECCHK n: n sectors were judged and every one recovered
      "XRECCHK": begin
        if (retry_recovery_runs != int'(a) || retry_recovery_failures != 0) begin
          fail_command($sformatf("%0d of %0d recovery runs judged, %0d not recovered",
                                 retry_recovery_runs, a, retry_recovery_failures));
        end
      end
      // XABORT n: n pre-empted passes are expected from here on
      "XABORT": retry_aborts_armed += int'(a);
      "XABORTCHK": begin
        if (retry_aborts_armed != 0) begin
          fail_command($sformatf("%0d expected abort beats never came", retry_aborts_armed));
          retry_aborts_armed = 0;
        end
      end
      // XSTARTS n: replay passes that entered the front end in the whole test
      "XSTARTS": begin
        if (retry_replay_starts != int'(a)) begin
          fail_command($sformatf("%0d replay passes started, expected %0d", retry_replay_starts, a
                       ));
        end
      end
      // XBLANK: the latest replay pass entered the front end as the close
      // beat of a pass cut before its first beat
      "XBLANK": begin
        if (!retry_replay_blank) begin
          fail_command("the latest replay pass is not one beat of zero codes without full scale");
        end
      end
      // XGAP g: clocks from the end of the latest replay to the next live start
      "XGAP": begin
        if (retry_live_sos - retry_replay_eos != a) begin
          fail_command($sformatf(
                       "live sector enters %0d clocks after the replay, expected %0d",
                       longint'(retry_live_sos - retry_replay_eos),
                       a
                       ));
        end
      end
      // XCOMMIT: the latest commit came before the latest replay started
      "XCOMMIT": begin
        if (commit_cycle == 0 || retry_replay_first <= commit_cycle) begin
          fail_command(
              $sformatf(
              "commit in clock %0d, replay started in clock %0d", commit_cycle, retry_replay_first
              ));
        end
      end
      // XHELD: the latest replay left the front end exactly as its live pass
      "XHELD": begin
        if (retry_replay_beats.size() != retry_live_beats.size()) begin
          fail_command($sformatf(
                       "replay has %0d front-end beats, live pass %0d",
                       retry_replay_beats.size(),
                       retry_live_beats.size()
                       ));
        end else begin
          int unsigned differ;
          differ = 0;
          foreach (retry_live_beats[k]) if (retry_replay_beats[k] !== retry_live_beats[k]) differ++;
          if (differ != 0) fail_command($sformatf("%0d replayed front-end beats differ", differ));
        end
      end
      // WRPL t: until a replayed decoder beat is seen
      "WRPL": begin
        while (!(rst_n && dec_valid && dec_replay)) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_command("no replayed decoder beat came");
            break;
          end
        end
      end
      // WRPLLAST t: until a replayed decoder beat with dec_last is seen
      "WRPLLAST": begin
        while (!(rst_n && dec_valid && dec_replay && dec_last)) begin
          @(posedge clk);
          if (cycle - start > a) begin
            fail_command("no replayed last beat came");
            break;
          end
        end
      end
      // WRPLSTART n t: until n replay passes have entered the front end
      "WRPLSTART": begin
        while (retry_replay_starts < int'(a)) begin
          @(posedge clk);
          if (cycle - start > b) begin
            fail_command($sformatf("replay pass %0d never started", a));
            break;
          end
        end
      end
      // WGAP n k: beats queued next enter the front end k clocks after the
      // last beat of the latest replay pass, which is n beats long
      "WGAP": begin
        if (retry_latency < 0) fail_command("WGAP before any live sector was timed");
        else retry_place(retry_replay_sos + a - 1 + b - longint'(retry_latency));
      end
      default:  known = 1'b0;
    endcase
  endtask

  // LIVE RECORD MONITOR
  // Each raw beat offered to the interpolator carries the live phase kept by
  // its buffer word: the value of the word's slot-2 beat, of the capture's
  // last beat when the word holds fewer than three, or of the slew beat when
  // that lies in slot 3 or 4 of the word. Words are counted from the slot in
  // which the capture started (the design's held_start_slot), and a beat
  // whose word keeps a beat ahead of the sector or in its tail is not
  // checked, because the head model records only gated beats. Tail beats
  // themselves are not checked either. Its difference from the
  // recorded slew live phase must equal the difference of the head model's
  // steps between those two beats. The captured sector is found in the head
  // model's record by its codes, and a pass whose codes fit several places
  // with different steps is counted as ambiguous, not checked. The slew beat
  // must be the captured beat that the head model sampled with the word of
  // the latest tr_slew_done clock that maps into the capture, which is the
  // beat it drove three clocks later.
  localparam int LIVE_W = 16;
  localparam int LIVE_BEAT_W = 13;
  localparam int LIVE_WORD_BEATS = 5;
  localparam int LIVE_SLOT = 2;
  localparam int LIVE_CANDIDATES = 4;  // places compared before giving up on a pass
  localparam int LIVE_WORD_TO_DRIVE = 3;  // clocks from a word on the port to the beat it samples

  logic live_pass_start;
  logic live_pass_abort;
  logic live_raw_valid;
  logic live_raw_ready;
  logic [47:0] live_raw_data;
  logic [LIVE_BEAT_W-1:0] live_raw_beat;
  logic [LIVE_W-1:0] live_raw_live;
  logic [LIVE_BEAT_W-1:0] live_slew_beat;
  logic [LIVE_W-1:0] live_slew_live;
  logic [LIVE_BEAT_W-1:0] live_sect_beats;
  logic [2:0] live_start_slot;
  logic live_has_tail;
  assign live_sect_beats = dut.frc_sect_beats;
  assign live_start_slot = dut.u_frc.u_buf.held_start_slot;
  assign live_has_tail = dut.u_frc.u_buf.held_tail != 0;
  assign live_pass_start = dut.frc_pass_start;
  assign live_pass_abort = dut.frc_pass_abort;
  assign live_raw_valid = dut.frc_raw_valid;
  assign live_raw_ready = dut.itp_raw_ready;
  assign live_raw_data = dut.frc_raw_data;
  assign live_raw_beat = dut.frc_raw_beat;
  assign live_raw_live = dut.frc_raw_live;
  assign live_slew_beat = dut.frc_slew_beat;
  assign live_slew_live = dut.frc_slew_live;
  logic live_slew_done;
  assign live_slew_done = dut.tr_slew_done;
  longint live_slew_clocks[$];

  logic live_open;
  logic live_complete;  // the last captured beat was taken
  logic live_have_slew;
  int live_offer_beat[$];
  logic [47:0] live_offer_data[$];
  logic [LIVE_W-1:0] live_offer_value[$];
  logic [LIVE_BEAT_W-1:0] live_pass_slew_beat;
  logic [LIVE_W-1:0] live_pass_slew_live;
  logic [LIVE_BEAT_W-1:0] live_pass_sect;
  logic [2:0] live_pass_start_slot;
  logic live_pass_tail;
  int unsigned live_passes;
  int unsigned live_passes_checked;
  int unsigned live_beats_checked;
  int unsigned live_beats_unchecked;
  int unsigned live_mismatches;
  int unsigned live_unmatched;
  int unsigned live_ambiguous;
  int unsigned live_slew_moves;
  int unsigned live_slew_checked;
  int unsigned live_slew_wrong;

  initial begin
    live_open = 1'b0;
    live_complete = 1'b0;
    live_have_slew = 1'b0;
    live_passes = 0;
    live_passes_checked = 0;
    live_beats_checked = 0;
    live_beats_unchecked = 0;
    live_mismatches = 0;
    live_unmatched = 0;
    live_ambiguous = 0;
    live_slew_moves = 0;
    live_slew_checked = 0;
    live_slew_wrong = 0;
  end

  // Gated beat of the head record driven in a clock, or -1
  function automatic int live_beat_of_clock(input longint clock);
    int low;
    int high;
    low = 0;
    high = int'(u_head.gated_clock.size()) - 1;
    while (low <= high) begin
      int middle;
      middle = (low + high) / 2;
      if (u_head.gated_clock[middle] == clock) return middle;
      if (u_head.gated_clock[middle] < clock) low = middle + 1;
      else high = middle - 1;
    end
    return -1;
  endfunction

  // Slew beat of the capture at place g, or -1 when a cut pass stops short of
  // the recorded one and an earlier slew end might be taken for it
  function automatic int live_expected_slew(input int g, input int count, input bit complete,
                                            input int recorded);
    if (!complete && recorded >= count) return -1;
    for (int i = int'(live_slew_clocks.size()) - 1; i >= 0; i--) begin
      int beat;
      beat = live_beat_of_clock(live_slew_clocks[i] + longint'(LIVE_WORD_TO_DRIVE));
      if (beat >= g && beat < g + count) return beat - g;
    end
    return complete ? 0 : -1;
  endfunction

  // Beat whose live phase word k keeps, or -1 while the pass has not shown it
  function automatic int live_kept_beat(input int k, input int count, input bit complete,
                                        input int slew);
    int first;
    int slot;
    first = k - (k + int'(live_pass_start_slot)) % LIVE_WORD_BEATS;
    slot = first + LIVE_SLOT;
    if (slew > slot && slew < first + LIVE_WORD_BEATS) slot = slew;
    if (slot < 0) return -1;
    if (slot < count) return slot;
    return (complete && !live_pass_tail) ? count - 1 : -1;
  endfunction

  task automatic live_check_pass();
    logic [47:0] codes[int];
    int places[$];
    longint expected[$];
    int count;
    int reference;
    int first;
    int slew;
    int wrong;
    int checked;
    bit agree;

    foreach (live_offer_beat[i]) if (!codes.exists(live_offer_beat[i])) codes[live_offer_beat[i]] = live_offer_data[i];
    count = codes.size();
    if (count == 0) return;
    live_passes++;
    for (int k = 0; k < count; k++) begin
      if (!codes.exists(k)) begin
        fail_command($sformatf("LIVE: replay offered %0d beats but not captured beat %0d", count, k));
        return;
      end
    end

    // Places in the head record whose codes fit the pass, latest first
    for (int g = int'(u_head.gated_codes.size()) - count; g >= 0 && places.size() < LIVE_CANDIDATES; g--) begin
      bit same;
      same = 1'b1;
      for (int k = 0; k < count && same; k++) same = u_head.gated_codes[g+k] === codes[k];
      if (same) places.push_back(g);
    end
    if (places.size() == 0) begin
      live_unmatched++;
      fail_command($sformatf("LIVE: the %0d beats of a replay pass are nowhere in the head model's record", count));
      return;
    end

    // Slew beat against the head model's clock of the slew word
    begin
      int expected_slew;
      expected_slew = live_expected_slew(places[0], count, live_complete, int'(live_pass_slew_beat));
      if (expected_slew >= 0) begin
        live_slew_checked++;
        if (expected_slew != int'(live_pass_slew_beat)) begin
          live_slew_wrong++;
          fail_command($sformatf("LIVE: recorded slew beat %0d, the head model sampled beat %0d with the slew word",
                                 live_pass_slew_beat, expected_slew));
        end
      end
    end

    // Differences are taken from the slew beat when it lies among the offered
    // beats, and otherwise from the first word whose kept beat is known.
    slew = int'(live_pass_slew_beat);
    first = -1;
    foreach (live_offer_beat[i]) begin
      if (first < 0 && live_kept_beat(live_offer_beat[i], count, live_complete, slew) >= 0) first = i;
    end
    if (slew < count) reference = slew;
    else if (first >= 0) reference = live_kept_beat(live_offer_beat[first], count, live_complete, slew);
    else reference = -1;

    agree = 1'b1;
    foreach (places[p]) begin
      foreach (live_offer_beat[i]) begin
        int beat;
        longint difference;
        beat = live_kept_beat(live_offer_beat[i], count, live_complete, slew);
        difference = -1;
        if (beat >= 0 && reference >= 0) begin
          difference = (u_head.gated_steps[places[p]+beat] - u_head.gated_steps[places[p]+reference])
              & ((64'd1 << LIVE_W) - 1);
        end
        if (p == 0) expected.push_back(difference);
        else if (expected[i] != difference) agree = 1'b0;
      end
    end
    if (!agree) begin
      live_ambiguous++;
      $display("[%0t] LIVE: replay pass of %0d beats fits %0d places of the head record with different steps, not checked",
               $time, count, places.size());
      return;
    end

    wrong = 0;
    checked = 0;
    foreach (live_offer_beat[i]) begin
      longint seen;
      if (expected[i] < 0) begin
        live_beats_unchecked++;
        continue;
      end
      checked++;
      if (slew < count) seen = longint'(LIVE_W'(live_offer_value[i] - live_pass_slew_live));
      else seen = longint'(LIVE_W'(live_offer_value[i] - live_offer_value[first]));
      live_beats_checked++;
      if (seen != expected[i]) begin
        if (wrong < REPORT_LIMIT) begin
          $display("[%0t] LIVE: captured beat %0d carries live %04h, slew beat %0d live %04h: difference %0d, head model %0d",
                   $time, live_offer_beat[i], live_offer_value[i], slew, live_pass_slew_live, seen, expected[i]);
        end
        wrong++;
      end
    end
    if (slew >= count) begin
      $display("[%0t] LIVE: slew beat %0d is not among the %0d offered beats, so only differences between words were checked",
               $time, slew, count);
    end
    live_passes_checked++;
    live_mismatches += wrong;
    $display("[%0t] LIVE: replay pass of %0d captured beats, %s, slew beat %0d, %0d of %0d offers checked, %0d wrong",
             $time, count, string'(live_complete ? "complete" : "cut short"), slew, checked,
             live_offer_beat.size(), wrong);
    if (wrong != 0) fail_command($sformatf("LIVE: %0d offered beats carry a live phase the head model did not sample", wrong));
  endtask

  task automatic live_close();
    if (live_open) live_check_pass();
    live_open = 1'b0;
    live_complete = 1'b0;
    live_have_slew = 1'b0;
    live_offer_beat.delete();
    live_offer_data.delete();
    live_offer_value.delete();
  endtask

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        live_close();
        continue;
      end
      if (live_slew_done) live_slew_clocks.push_back(u_head.clocks);
      if (live_pass_start) begin
        live_close();
        live_open = 1'b1;
        live_pass_sect = live_sect_beats;
        live_pass_start_slot = live_start_slot;
        live_pass_tail = live_has_tail;
      end
      if (live_open && live_raw_valid && live_raw_beat < live_pass_sect) begin
        if (!live_have_slew) begin
          live_pass_slew_beat = live_slew_beat;
          live_pass_slew_live = live_slew_live;
          live_have_slew = 1'b1;
        end else if (live_slew_beat !== live_pass_slew_beat || live_slew_live !== live_pass_slew_live) begin
          live_slew_moves++;
          fail_command($sformatf("LIVE: slew record moved during a pass, beat %0d live %04h to beat %0d live %04h",
                                 live_pass_slew_beat, live_pass_slew_live, live_slew_beat, live_slew_live));
          live_pass_slew_beat = live_slew_beat;
          live_pass_slew_live = live_slew_live;
        end
        live_offer_beat.push_back(int'(live_raw_beat));
        live_offer_data.push_back(live_raw_data);
        live_offer_value.push_back(live_raw_live);
        if (live_raw_beat == live_pass_sect - 1 && live_raw_ready) begin
          live_complete = 1'b1;
          live_close();
        end
      end
      if (live_pass_abort) live_close();
    end

  // ADAPTATION CHECKS
  // ACENT reference limit check: centroid of the coefficient magnitudes
  // read from RB_COEF0..9 against a reference, judged when check is 1.
  // APHASE from limit check: sampling phase of the latest modelled sector
  // from sample from to its end against its settled value, the lock rule.
  // RNEAR addr limit mask: a signed field within limit of its snapshot.
  // RFAR addr limit mask: a signed field more than limit from its snapshot.
  // The command word is parsed again into name, and only the coefficient field of a read is used.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic run_adapt_command(input string op, input string line, output logic known);
    string name;
    real reference, limit;
    int check;
    known = 1'b1;
    case (op)
      "ACENT": begin
        logic [31:0] data;
        logic error;
        int coef[10];
        real weighted, total, centroid;
        if ($sscanf(line, "%s %f %f %d", name, reference, limit, check) != 4) begin
          fail_command($sformatf("bad check '%s'", line));
          return;
        end
        weighted = 0.0;
        total = 0.0;
        for (int k = 0; k < 10; k++) begin
          u_apb.read(12'h080 + 12'(4 * k), data, error);
          if (error) fail_command($sformatf("RB_COEF%0d answered pslverr", k));
          coef[k] = int'($signed(data[9:0]));
          weighted += k * crb_head_pkg::magnitude(real'(coef[k]));
          total += crb_head_pkg::magnitude(real'(coef[k]));
        end
        centroid = total == 0.0 ? -1.0 : weighted / total;
        $display("[%0t] CENTROID: coefficients %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d, centroid %.3f, reference %.3f, distance %.3f, limit %.3f: %s",
                 $time, coef[0], coef[1], coef[2], coef[3], coef[4], coef[5], coef[6], coef[7],
                 coef[8], coef[9], centroid, reference,
                 crb_head_pkg::magnitude(centroid - reference), limit,
                 check == 0 ? "INFO" : crb_head_pkg::magnitude(centroid - reference) <= limit ?
                 "PASS" : "FAIL");
        if (check != 0 && !(crb_head_pkg::magnitude(centroid - reference) <= limit)) begin
          fail_command($sformatf("coefficient centroid %.3f, reference %.3f", centroid, reference));
        end
      end
      "APHASE": begin
        crb_head_pkg::head_sector sector;
        int from, last, count, worst_at;
        real settled, worst;
        if ($sscanf(line, "%s %d %f %d", name, from, limit, check) != 4
            || u_head.sectors.size() == 0) begin
          fail_command($sformatf("bad check '%s'", line));
          return;
        end
        sector = u_head.sectors[u_head.sectors.size()-1];
        last = sector.phase_error.size() - 1;
        if (from < 0 || from > last) begin
          fail_command($sformatf("APHASE %s: sample %0d outside the %0d played", sector.name, from,
                                 sector.phase_error.size()));
          return;
        end

        // Settled value and worst excursion
        settled = 0.0;
        count = 0;
        for (int n = from; n <= last; n++) begin
          settled += sector.phase_error[n];
          count++;
        end
        settled = settled / count;
        worst = 0.0;
        worst_at = from;
        for (int n = from; n <= last; n++) begin
          if (crb_head_pkg::magnitude(sector.phase_error[n] - settled) > worst) begin
            worst = crb_head_pkg::magnitude(sector.phase_error[n] - settled);
            worst_at = n;
          end
        end
        $display("PHASE %s: start %.3f UI, %.0f ppm, settled %.3f UI over samples %0d to %0d, %.3f UI at sample %0d, worst excursion %.3f UI at %0d, limit %.3f: %s",
                 sector.name, sector.phase, sector.ppm, settled, from, last,
                 sector.phase_error[from], from, worst, worst_at, limit,
                 check == 0 ? "INFO" : worst <= limit ? "PASS" : "FAIL");
        if (check != 0 && worst > limit) begin
          fail_command($sformatf("sampling phase %.3f UI from its settled value", worst));
        end
      end
      "RNEAR", "RFAR": begin
        logic [31:0] data;
        logic error;
        int address, tolerance, width;
        longint field, held;
        logic [31:0] mask;
        if ($sscanf(line, "%s %h %h %h", name, address, tolerance, mask) != 4
            || !snapshot.exists(address)) begin
          fail_command($sformatf("bad check '%s'", line));
          return;
        end
        u_apb.read(address[11:0], data, error);
        width = $clog2(longint'(mask) + 1);
        field = longint'({32'h0, data & mask});
        held = longint'({32'h0, snapshot[address] & mask});
        if (field >= (64'sd1 <<< (width - 1))) field -= 64'sd1 <<< width;
        if (held >= (64'sd1 <<< (width - 1))) held -= 64'sd1 <<< width;
        $display("[%0t] register 0x%03h field %0d, snapshot %0d, distance %s %0d", $time,
                 address[11:0], field, held, op == "RFAR" ? "over" : "at most", tolerance);
        if (error || (op == "RFAR") == (field - held <= longint'(tolerance)
                                        && held - field <= longint'(tolerance))) begin
          fail_command($sformatf("register 0x%03h went from %0d to %0d", address[11:0], held,
                                 field));
        end
      end
      default: known = 1'b0;
    endcase
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  task automatic run_live_command(input string op, input longint unsigned a, output logic known);
  /* verilator lint_on UNUSEDSIGNAL */
    known = 1'b1;
    case (op)
      // XLIVE n: at least n replay passes had their live record checked, and none was wrong
      "XLIVE": begin
        $display("[%0t] LIVE RECORD: %0d passes, %0d checked, %0d offers checked, %0d not decided, %0d wrong, %0d unmatched, %0d ambiguous, %0d slew beats checked, %0d wrong",
                 $time, live_passes, live_passes_checked, live_beats_checked, live_beats_unchecked,
                 live_mismatches, live_unmatched, live_ambiguous, live_slew_checked, live_slew_wrong);
        if (live_passes_checked < int'(a) || live_slew_checked < int'(a) || live_mismatches != 0
            || live_unmatched != 0 || live_ambiguous != 0 || live_slew_moves != 0 || live_slew_wrong != 0) begin
          fail_command($sformatf("live record: %0d passes checked of %0d expected, %0d wrong", live_passes_checked, a,
                                 live_mismatches));
        end
      end
      default: known = 1'b0;
    endcase
  endtask

  // TIMED READS
  // RAT rise offset addr value mask mode reads a register with its first
  // access cycle in clock c0 + offset of a sector, c0 being the clock its
  // first beat is at the front-end output. A positive rise n picks the n-th
  // gate rise since the start, with c0 three clocks after the gate is first
  // sampled high. A negative rise -n picks the n-th live sector seen at the
  // front-end output, for a sector that starts late. Mode 0 expects the
  // value, mode 1 expects the field to have moved by the value since the
  // last timed read of that register, and mode 2 only keeps the field.
  // WAT rise offset waits so that the next transfer's access phase is in
  // clock c0 + offset. WPS pass offset waits so that the next queued beat is
  // sampled at the edge that ends clock offset after the pass-th clock with
  // frc_pass_start.
  longint unsigned gate_rise_cycles[$];
  longint unsigned pass_start_cycles[$];
  longint unsigned live_start_cycles[$];
  logic [31:0] timed_reads[int];
  logic timed_previous_gate;

  initial timed_previous_gate = 1'b0;

  // Flops hold random values before the first edge, so clock 0 is skipped.
  always @(negedge clk) begin
    if (!timed_previous_gate && read_gate) gate_rise_cycles.push_back(cycle);
    if (cycle != 0 && rst_n && dut.frc_pass_start) pass_start_cycles.push_back(cycle);
    if (cycle != 0 && rst_n && retry_sfe_sb[SB_VALID] && retry_sfe_sb[SB_SOS]
        && !retry_sfe_sb[SB_REPLAY])
      live_start_cycles.push_back(cycle);
    timed_previous_gate <= read_gate;
  end

  localparam int TIMED_GATE = 0;
  localparam int TIMED_PASS = 1;
  localparam int TIMED_LIVE = 2;
  localparam int TIMED_DONE = 0;
  localparam int TIMED_MISSING = 1;
  localparam int TIMED_LATE = 2;

  function automatic int timed_count(input int list);
    case (list)
      TIMED_PASS: return pass_start_cycles.size();
      TIMED_LIVE: return live_start_cycles.size();
      default: return gate_rise_cycles.size();
    endcase
  endfunction

  function automatic longint unsigned timed_entry(input int list, input int index);
    case (list)
      TIMED_PASS: return pass_start_cycles[index];
      TIMED_LIVE: return live_start_cycles[index];
      default: return gate_rise_cycles[index];
    endcase
  endfunction

  // Wait of RAT, WAT and WPS
  // The count-th entry of a start list must come within 100,000 clocks. A
  // command that ends after the falling edge of clock target is too late.
  task automatic timed_wait(input int list, input int count, input longint adjust,
                            output longint unsigned target, output int result);
    longint unsigned start;
    target = 0;
    start = cycle;
    while (timed_count(list) < count) begin
      @(posedge clk);
      if (cycle - start > 100_000) begin
        result = TIMED_MISSING;
        return;
      end
    end
    target = timed_entry(list, count - 1) + longint'(adjust);
    if (cycle > target || (cycle == target && !clk)) begin
      result = TIMED_LATE;
      return;
    end
    while (cycle < target) begin
      @(posedge clk);
      #1;
    end
    result = TIMED_DONE;
  endtask

  task automatic run_timed_read_command(input string op, input string line, output logic known);
    int rise, offset, mode, result;
    logic [31:0] address, value, mask, data, want;
    logic error;
    longint unsigned target;
    known = 1'b1;
    if (op != "RAT" && op != "WAT" && op != "WPS") begin
      known = 1'b0;
      return;
    end
    if (op == "WPS") begin
      if ($sscanf(line, "%s %d %d", op, rise, offset) != 3 || rise < 1 || offset < 2) begin
        fail_command($sformatf("bad pass wait '%s'", line));
        return;
      end
      timed_wait(TIMED_PASS, rise, longint'(offset) - 1, target, result);
      if (result == TIMED_MISSING) begin
        fail_command($sformatf("pass start %0d never came", rise));
      end else if (result == TIMED_LATE) begin
        fail_command($sformatf("WPS at %0d clocks after pass start %0d (clock %0d) comes too late",
                               offset, rise, pass_start_cycles[rise-1]));
      end else if (u_head.pending() != 0) begin
        fail_command("WPS with beats still queued");
      end
      return;
    end
    if (op == "WAT") begin
      {address, value, mask, mode} = '0;
      if ($sscanf(line, "%s %d %d", op, rise, offset) != 3) rise = 0;
    end else if ($sscanf(line, "%s %d %d %h %h %h %d", op, rise, offset, address, value, mask, mode)
                 != 7) begin
      rise = 0;
    end
    if (rise == 0 || offset < 1) begin
      fail_command($sformatf("bad timed read '%s'", line));
      return;
    end
    // The setup phase is driven in clock target, so the first access cycle
    // is target + 1.
    timed_wait(rise > 0 ? TIMED_GATE : TIMED_LIVE, rise > 0 ? rise : -rise,
               (rise > 0 ? 3 : 0) + longint'(offset) - 1, target, result);
    if (result == TIMED_MISSING) begin
      fail_command($sformatf("sector start %0d never came", rise));
      return;
    end
    if (result == TIMED_LATE) begin
      fail_command($sformatf("%s at c0 + %0d of rise %0d comes too late", op, offset, rise));
      return;
    end
    if (op == "WAT") return;
    u_apb.read(address[11:0], data, error);

    // A mode 1 read with no earlier read of its register cannot match.
    want = mode == 1 ? (timed_reads.exists(int'(address)) ? timed_reads[int'(address)] + value :
                        ~data) : value;
    $display("[%0t] timed read 0x%03h at c0 + %0d of rise %0d (clock %0d): 0x%08h%s", $time,
             address[11:0], offset, rise, target + 1, data & mask, mode == 2 ? "" :
             $sformatf(", expected 0x%08h", want & mask));
    if (error || (mode != 2 && (data & mask) != (want & mask))) begin
      fail_command($sformatf("timed read 0x%03h at c0 + %0d of rise %0d is 0x%08h, expected 0x%08h",
                             address[11:0], offset, rise, data & mask, want & mask));
    end
    timed_reads[int'(address)] = data;
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (budget != 0 && cycle > budget) begin
      $display("TEST %s FAIL: cycle budget of %0d clocks exceeded", test_name, budget);
      $fatal(1, "watchdog");
    end
  end

  // MAIN
  initial begin
    string line;
    int unsigned errors;
    budget = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    if (test_name == "" || stim_path == "") begin
      $display("TEST FAIL: +test and +stim are required");
      $fatal(1, "arguments");
    end
    stim = $fopen(stim_path, "r");
    if (stim == 0) begin
      $display("TEST %s FAIL: cannot open %s", test_name, stim_path);
      $fatal(1, "stimulus");
    end

    // Reset falls before the first clock edge, so that its falling edge
    // reaches every flop whose reset input starts out high. Flops whose reset
    // input starts out low take their reset value at the first clock edge,
    // and the outputs are checked after it.
    rst_n = 1'b1;
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    check_reset_outputs();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    @(posedge clk);

    while ($fgets(line, stim) != 0) run_command(line);
    $fclose(stim);

    repeat (4) @(posedge clk);
    if (u_head.pending() != 0) fail_command("stimulus beats left over");
    if (u_scoreboard.pending() != 0) begin
      fail_kind("bytes", $sformatf("%0d expected decoder beats never came", u_scoreboard.pending()));
    end
    if (decisions.size() != 0) fail_command("expected decisions left over");
    if (lock_runs != 0) begin
      $display(
          "LOCK SUMMARY %s: %0d runs, %0d locked, worst excursion after the lock symbol %.3f UI, latest first correct symbol %0d",
          test_name, lock_runs, lock_runs - lock_failures, lock_worst_excursion,
          lock_latest_correct);
    end
    if (retry_lock_runs != 0) begin
      $display("REPLAY LOCK SUMMARY %s: %0d passes, %0d locked, worst phase excursion %.3f UI",
               test_name, retry_lock_runs, retry_lock_runs - retry_lock_failures, retry_lock_worst);
    end
    if (u_apb.errors != 0) kind_failures["apb"] = u_apb.errors;
    if (u_scoreboard.errors != 0) kind_failures["stream"] = u_scoreboard.errors;
    if (fdts_errors != 0) kind_failures["decisions"] = fdts_errors;
    if (reset_errors != 0) kind_failures["reset"] = reset_errors;
    if (lock_failures != 0) kind_failures["lock"] = lock_failures;
    if (loop_failures != 0) kind_failures["loop"] = loop_failures;
    errors = 0;
    foreach (kind_failures[kind]) errors += kind_failures[kind];
    $display(
        "TEST %s: %0d clocks, %0d APB transfers, %0d decoder beats, %0d sectors, %0d phase moves",
        test_name, cycle, u_apb.transfers, u_scoreboard.beats_seen, u_scoreboard.sectors_seen,
        u_head.phase_moves);
    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      // One line per failed kind, then their count, for run_top.sh
      foreach (kind_failures[kind]) $display("CHECK %s %s FAIL", test_name, kind);
      $display("CHECK %s END %0d", test_name, kind_failures.num());
      $display(
          "TEST %s FAIL: %0d APB, %0d scoreboard, %0d decisions, %0d reset, %0d lock, %0d loop, %0d checks of other kinds",
          test_name, u_apb.errors, u_scoreboard.errors, fdts_errors, reset_errors, lock_failures,
          loop_failures, errors - u_apb.errors - u_scoreboard.errors - fdts_errors - reset_errors
          - lock_failures - loop_failures);

      // A coverage run of a known failure ends with $finish, which writes the counters.
      if ($test$plusargs("keep_counters")) $finish;
      else $fatal(1, "test failed");
    end
  end

endmodule
