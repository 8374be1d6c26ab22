// Replay interpolator testbench: replays model vectors and checks every output beat.
module crb_itp_tb;

  `include "crb_defs.vh"

  localparam MAX_BEATS = 6144;
  localparam MAX_OUT = 6400;
  localparam FILL_HELD = 2;
  localparam FILL_RETIMED = 16;
  localparam SOS_DELAY = 4;  // K-th raw beat taken to beat 0 on the outputs
  localparam QUIET_CLOCKS = 12;
  localparam CUT_NONE = 0;
  localparam CUT_RESET = 1;  // rst_n for two clocks, next pass in the first clock after
  localparam CUT_RESTART = 2;  // next pass starts during this one

  // CLOCK AND RESET
  reg clk;
  reg rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // DUT
  reg frc_raw_valid;
  reg [CRB_ADC_BUS_W-1:0] frc_raw_data;
  reg [CRB_BEAT_IDX_W-1:0] frc_raw_beat;
  reg frc_raw_last;
  reg [CRB_LIVE_PHASE_W-1:0] frc_raw_live;
  reg [CRB_BEAT_IDX_W-1:0] frc_sect_beats;
  reg frc_pass_start;
  reg frc_pass_retimed;
  reg frc_pass_abort;
  reg [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_first;
  reg [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_last;
  reg [CRB_SPANS-1:0] frc_span_valid;
  reg [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  reg [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  reg [CRB_LIVE_PHASE_W-1:0] frc_slew_live;
  reg [CRB_PHASE_W-1:0] tr_itp_phase;
  wire itp_raw_ready;
  wire itp_valid;
  wire itp_sos;
  wire itp_eos;
  wire [CRB_RPL_BUS_W-1:0] itp_data;
  wire [CRB_LANES-1:0] itp_fullscale;
  wire itp_span;

  crb_itp u_itp (
      .clk(clk),
      .rst_n(rst_n),
      .frc_raw_valid(frc_raw_valid),
      .frc_raw_data(frc_raw_data),
      .frc_raw_beat(frc_raw_beat),
      .frc_raw_last(frc_raw_last),
      .frc_raw_live(frc_raw_live),
      .frc_sect_beats(frc_sect_beats),
      .frc_pass_start(frc_pass_start),
      .frc_pass_retimed(frc_pass_retimed),
      .frc_pass_abort(frc_pass_abort),
      .frc_span_first(frc_span_first),
      .frc_span_last(frc_span_last),
      .frc_span_valid(frc_span_valid),
      .regs_alt_span(regs_alt_span),
      .frc_slew_beat(frc_slew_beat),
      .frc_slew_live(frc_slew_live),
      .tr_itp_phase(tr_itp_phase),
      .itp_raw_ready(itp_raw_ready),
      .itp_valid(itp_valid),
      .itp_sos(itp_sos),
      .itp_eos(itp_eos),
      .itp_data(itp_data),
      .itp_fullscale(itp_fullscale),
      .itp_span(itp_span)
  );

  // PASS VECTORS
  reg [CRB_ADC_BUS_W-1:0] raw_data[0:MAX_BEATS-1];
  reg raw_last[0:MAX_BEATS-1];
  reg [CRB_LIVE_PHASE_W-1:0] raw_live[0:MAX_BEATS-1];
  reg [CRB_PHASE_W-1:0] phase[0:MAX_OUT-1];
  reg [CRB_RPL_BUS_W-1:0] exp_data[0:MAX_OUT-1];
  reg [CRB_LANES-1:0] exp_full[0:MAX_OUT-1];
  reg exp_sos[0:MAX_OUT-1];
  reg exp_eos[0:MAX_OUT-1];
  reg exp_span[0:MAX_OUT-1];
  integer raw_count;
  integer phase_count;
  integer exp_count;
  integer pass_retimed;
  reg [CRB_ALT_SPAN_W-1:0] pass_alt_span;
  reg [CRB_SPANS-1:0] pass_span_valid;
  integer pass_first[0:CRB_SPANS-1];
  integer pass_last[0:CRB_SPANS-1];
  integer pass_delay;
  integer pass_abort;
  integer pass_slew_beat;
  integer pass_sect;  // sector beats ahead of the tail, or -1 for all raw beats
  reg [CRB_LIVE_PHASE_W-1:0] pass_slew_live;
  integer pass_cut;  // how the pass is cut short other than by an abort
  integer pass_cut_clock;
  reg chain_start;  // the next pass starts in the current clock

  reg itp_raw_ready_prev;
  integer errors = 0;
  integer passes = 0;
  integer beats_checked = 0;

  task automatic fail(input [8*64-1:0] what, input integer index);
    errors = errors + 1;
    if (errors <= 20) $display("itp unit: mismatch %0s at beat %0d", what, index);
  endtask

  // RUN ONE PASS
  task automatic run_pass(input [8*64-1:0] name);
    integer clock;
    integer taken;
    integer fill;
    integer fill_clock;
    integer got;
    integer quiet;
    integer span;
    reg offered;
    reg done;
    reg wait_edge;
    reg chained;
    begin
      fill = (pass_retimed != 0) ? FILL_RETIMED : FILL_HELD;
      if (raw_count < fill) fill = raw_count;

      // Idle gap with a wandering phase
      if (!chain_start) begin
        repeat ($urandom_range(6, 2)) begin
          @(negedge clk);
          tr_itp_phase = CRB_PHASE_W'($urandom_range(2 ** CRB_PHASE_W - 1));
        end
      end
      wait_edge = !chain_start;
      chain_start = 1'b0;

      for (span = 0; span < CRB_SPANS; span = span + 1) begin
        frc_span_first[span*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] = pass_first[span][CRB_BEAT_IDX_W-1:0];
        frc_span_last[span*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W] = pass_last[span][CRB_BEAT_IDX_W-1:0];
      end
      frc_span_valid = pass_span_valid;
      regs_alt_span = pass_alt_span;
      frc_pass_retimed = pass_retimed[0];
      frc_slew_beat = pass_slew_beat[CRB_BEAT_IDX_W-1:0];
      frc_sect_beats = (pass_sect < 0) ? raw_count[CRB_BEAT_IDX_W-1:0] : pass_sect[CRB_BEAT_IDX_W-1:0];
      frc_slew_live = pass_slew_live;

      clock = 0;
      taken = 0;
      fill_clock = -1;
      got = 0;
      quiet = 0;
      offered = 1'b0;
      done = 1'b0;
      while (!done) begin
        // A chained start shares its first clock with the cut pass, whose
        // outputs in that clock were checked there.
        chained = !wait_edge;
        if (wait_edge) @(negedge clk);
        wait_edge = 1'b1;

        // Handshake of the previous clock
        if (offered && itp_raw_ready_prev) begin
          taken = taken + 1;
          if (taken == fill) fill_clock = clock - 1;
        end

        // Outputs of this clock
        if (!chained && itp_valid) begin
          if (got >= exp_count) begin
            fail("extra beat", got);
          end else begin
            if (itp_data !== exp_data[got]) begin
              fail("data", got);
              if (errors <= 20) $display("  %0s: got %h expected %h", name, itp_data, exp_data[got]);
            end
            if (itp_fullscale !== exp_full[got]) fail("fullscale", got);
            if (itp_span !== exp_span[got]) fail("span", got);
            if (itp_sos !== exp_sos[got]) fail("sos", got);
            if (itp_eos !== exp_eos[got]) fail("eos", got);
            if (got == 0 && clock != fill_clock + SOS_DELAY) fail("sos clock", got);
            beats_checked = beats_checked + 1;
          end
          got = got + 1;
        end else if (!chained && got > 0 && got < exp_count) begin
          fail("gap", got);
          got = exp_count + 1;
        end

        // Reset and restart cuts
        if (pass_cut == CUT_RESET && clock > pass_cut_clock && (itp_valid !== 1'b0 || itp_raw_ready !== 1'b0)) begin
          fail("outputs in reset", got);
        end
        if (pass_cut == CUT_RESET && clock == pass_cut_clock) rst_n = 1'b0;
        if (pass_cut == CUT_RESET && clock == pass_cut_clock + 2) begin
          rst_n = 1'b1;
          chain_start = 1'b1;
          done = 1'b1;
        end
        if (pass_cut == CUT_RESTART && clock == pass_cut_clock) begin
          chain_start = 1'b1;
          done = 1'b1;
        end

        // Inputs of this clock
        frc_pass_start = (clock == 0);
        frc_pass_abort = (clock == pass_abort);
        offered = (clock >= pass_delay) && (taken < raw_count) && (pass_abort < 0 || clock < pass_abort) &&
            (pass_cut == CUT_NONE || clock < pass_cut_clock);
        frc_raw_valid = offered;
        frc_raw_data = offered ? raw_data[taken] : {CRB_ADC_BUS_W{1'b0}};
        frc_raw_beat = offered ? taken[CRB_BEAT_IDX_W-1:0] : {CRB_BEAT_IDX_W{1'b0}};
        frc_raw_last = offered && raw_last[taken];
        frc_raw_live = offered ? raw_live[taken] : CRB_LIVE_PHASE_W'($urandom_range(2 ** CRB_LIVE_PHASE_W - 1));
        if (fill_clock >= 0 && clock > fill_clock && clock - fill_clock - 1 < phase_count) begin
          tr_itp_phase = phase[clock-fill_clock-1];
        end else if (fill_clock < 0) begin
          tr_itp_phase = CRB_PHASE_W'($urandom_range(2 ** CRB_PHASE_W - 1));
        end
        itp_raw_ready_prev = itp_raw_ready;

        // End after the expected beats and a quiet stretch
        if (got >= exp_count && ((pass_abort < 0) ? (fill_clock >= 0) : (clock > pass_abort))) quiet = quiet + 1;
        if (quiet > QUIET_CLOCKS) done = 1'b1;
        if (clock > raw_count * 2 + 200) begin
          fail("watchdog", got);
          done = 1'b1;
        end
        clock = clock + 1;
      end

      if (fill_clock >= 0 && fill_clock != pass_delay - 1 + fill) begin
        fail("fill clock", fill_clock);
      end
      if (got != exp_count) begin
        fail("beat count", got);
        if (errors <= 20) $display("  %0s: got %0d beats, expected %0d", name, got, exp_count);
      end
      frc_raw_valid = 1'b0;
      frc_raw_last = 1'b0;
      frc_pass_start = 1'b0;
      frc_pass_abort = 1'b0;
      passes = passes + 1;
    end
  endtask

  // VECTOR FILES
  task automatic run_file(input [8*64-1:0] name, input [8*256-1:0] path);
    integer file;
    integer status;
    integer value[0:15];
    reg [8*1024-1:0] line;
    reg [8*8-1:0] kind;
    reg [63:0] wide;
    reg [31:0] live;
    reg [7:0] full_bits;
    reg have_pass;
    begin
      file = $fopen(path, "r");
      if (file == 0) begin
        $display("itp unit: cannot open %0s", path);
        $fatal(1);
      end
      have_pass = 1'b0;
      while (!$feof(file)) begin
        line = 0;
        status = $fgets(line, file);
        if (status > 0 && line[8*status-1-:8] != "#") begin
          status = $sscanf(line, "%s", kind);
          if (kind == "P") begin
            if (have_pass) run_pass(name);
            status = $sscanf(line, "P %d %h %h %d %d %d %d %d %d %d %d %d %d %d %h", pass_retimed, pass_alt_span,
                             pass_span_valid, pass_first[0], pass_last[0], pass_first[1], pass_last[1], pass_first[2],
                             pass_last[2], pass_first[3], pass_last[3], pass_delay, pass_abort, pass_slew_beat,
                             live);
            pass_slew_live = live[CRB_LIVE_PHASE_W-1:0];
            if (status != 15 || pass_slew_beat < 0 || pass_slew_beat >= 2 ** CRB_BEAT_IDX_W ||
                live >= 2 ** CRB_LIVE_PHASE_W) begin
              $display("itp unit: bad P line in %0s", path);
              $fatal(1);
            end
            have_pass = 1'b1;
            pass_cut = CUT_NONE;
            pass_cut_clock = -1;
            pass_sect = -1;
            raw_count = 0;
            phase_count = 0;
            exp_count = 0;
          end else if (kind == "R") begin
            status = $sscanf(line, "R %d %d %h %h", value[0], value[1], wide, live);
            if (status != 4 || value[0] != raw_count || raw_count >= MAX_BEATS || live >= 2 ** CRB_LIVE_PHASE_W) begin
              $display("itp unit: bad R line in %0s", path);
              $fatal(1);
            end
            raw_data[raw_count] = wide[CRB_ADC_BUS_W-1:0];
            raw_last[raw_count] = value[1][0];
            raw_live[raw_count] = live[CRB_LIVE_PHASE_W-1:0];
            raw_count = raw_count + 1;
          end else if (kind == "H") begin
            status = $sscanf(line, "H %d", value[0]);
            if (status != 1 || phase_count >= MAX_OUT) begin
              $display("itp unit: bad H line in %0s", path);
              $fatal(1);
            end
            phase[phase_count] = value[0][CRB_PHASE_W-1:0];
            phase_count = phase_count + 1;
          end else if (kind == "C") begin
            status = $sscanf(line, "C %d %d", pass_cut, pass_cut_clock);
            if (status != 2 || pass_cut < CUT_RESET || pass_cut > CUT_RESTART || pass_cut_clock < 1) begin
              $display("itp unit: bad C line in %0s", path);
              $fatal(1);
            end
          end else if (kind == "S") begin
            status = $sscanf(line, "S %d", pass_sect);
            if (status != 1 || pass_sect < 1 || pass_sect >= 2 ** CRB_BEAT_IDX_W) begin
              $display("itp unit: bad S line in %0s", path);
              $fatal(1);
            end
          end else if (kind == "O") begin
            status = $sscanf(line, "O %d %d %h %h %d", value[0], value[1], wide, full_bits, value[2]);
            if (status != 5 || exp_count >= MAX_OUT) begin
              $display("itp unit: bad O line in %0s", path);
              $fatal(1);
            end
            exp_sos[exp_count] = value[0][0];
            exp_eos[exp_count] = value[1][0];
            exp_data[exp_count] = wide;
            exp_full[exp_count] = full_bits;
            exp_span[exp_count] = value[2][0];
            exp_count = exp_count + 1;
          end else if (status > 0) begin
            $display("itp unit: unknown line in %0s: %0s", path, line);
            $fatal(1);
          end
        end
      end
      if (have_pass) run_pass(name);
      $fclose(file);
    end
  endtask

  // MAIN
  initial begin
    reg [8*256-1:0] list_path;
    reg [8*64-1:0] name;
    reg [8*256-1:0] path;
    integer list;
    integer status;
    integer errors_before;

    frc_raw_valid = 1'b0;
    frc_raw_data = {CRB_ADC_BUS_W{1'b0}};
    frc_raw_beat = {CRB_BEAT_IDX_W{1'b0}};
    frc_raw_last = 1'b0;
    frc_raw_live = {CRB_LIVE_PHASE_W{1'b0}};
    frc_slew_beat = {CRB_BEAT_IDX_W{1'b0}};
    frc_sect_beats = {CRB_BEAT_IDX_W{1'b0}};
    frc_slew_live = {CRB_LIVE_PHASE_W{1'b0}};
    frc_pass_start = 1'b0;
    frc_pass_retimed = 1'b0;
    frc_pass_abort = 1'b0;
    frc_span_first = {CRB_SPANS * CRB_BEAT_IDX_W{1'b0}};
    frc_span_last = {CRB_SPANS * CRB_BEAT_IDX_W{1'b0}};
    frc_span_valid = {CRB_SPANS{1'b0}};
    regs_alt_span = {CRB_ALT_SPAN_W{1'b0}};
    tr_itp_phase = {CRB_PHASE_W{1'b0}};
    rst_n = 1'b0;
    itp_raw_ready_prev = 1'b0;
    chain_start = 1'b0;

    if (!$value$plusargs("cases=%s", list_path)) begin
      $display("itp unit: no +cases= list");
      $fatal(1);
    end

    repeat (3) @(negedge clk);
    if (itp_valid !== 1'b0 || itp_raw_ready !== 1'b0) fail("reset outputs", 0);
    rst_n = 1'b1;

    list = $fopen(list_path, "r");
    if (list == 0) begin
      $display("itp unit: cannot open %0s", list_path);
      $fatal(1);
    end
    while (!$feof(list)) begin
      status = $fscanf(list, "%s %s\n", name, path);
      if (status == 2) begin
        errors_before = errors;
        run_file(name, path);
        $display("itp unit: case %0s %0s", name, (errors == errors_before) ? "ok" : "FAILED");
      end
    end
    $fclose(list);

    $display("itp unit: %0d passes, %0d beats checked, %0d errors", passes, beats_checked, errors);
    if (errors == 0 && passes > 0 && beats_checked > 0) $display("itp unit: PASS");
    else $display("itp unit: FAIL");
    $finish;
  end

endmodule
