package crb_head_pkg;

  localparam int STEPS = 128;  // phase word steps per UI
  localparam int LANES = 8;
  localparam int ADC_W = 6;
  localparam int ADC_MIN = -32;
  localparam int ADC_MAX = 31;
  localparam int REACH = 24;  // transitions summed on each side of a sample
  localparam real TWO_PI = 6.283185307179586;

  // EVENT KINDS
  localparam int EVENT_GAIN = 0;  // amplitude times a over [first, last]
  localparam int EVENT_PHASE = 1;  // phase ramps by a UI over [first, last], then holds
  localparam int EVENT_ASPERITY = 2;  // baseline of a codes from first, rise of b symbols
  localparam int EVENT_CODE = 3;  // full scale on every b-th sample of [first, last]

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  // SECTOR
  // One written sector with its channel. The record fields are filled while
  // the sector is played and read by the lock and recovery checks.
  // The class lives in the package file, which names the package. Its
  // fields are set by the head model and read by the testbench monitors,
  // which Verilator does not count inside the package.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class head_sector;
    string name;
    real pw50;  // UI
    real amplitude;  // codes at the peak of an isolated transition
    real noise;  // codes rms
    real ppm;  // positive: the sampling clock runs slower than the written symbols
    real phase;  // sampling phase of symbol 0 at the first beat, UI
    int reference;  // word at which phase holds, or -1 for the word applied at the first beat
    real gain;  // preamp gain error, linear
    real corner;  // high-pass corner, fraction of the symbol rate
    real offset;  // codes
    real ta_tau;  // asperity decay constant, symbols
    real ta_floor;  // asperity ends below this baseline, codes
    real taps[4];  // symbol response instead of the Lorentzian when any is nonzero
    real target[4];  // target of the equalized samples, for the error checks
    int run_on;  // idle beats after the sector that still read its track
    longint unsigned noise_state;
    bit bits[$];
    int event_kind[$];
    int event_first[$];
    int event_last[$];
    real event_a[$];
    real event_b[$];

    // Checks requested by the stimulus.
    bit check_lock;
    int lock_from;  // symbol
    int preamble;  // symbols
    int eq_delay;  // symbols from written bit to equalized sample
    real centre;  // sampling phase at which eq_delay holds, UI
    real tolerance;  // UI
    int mse_from;  // window of the detector error check, samples
    int mse_to;
    real mse_limit;
    int drift_from;  // windowed mean of the detector error, samples
    int drift_window;
    real drift_limit;

    // Record.
    int beats;
    longint start_steps;
    real lowpass;
    real phase_error[$];  // true sampling phase of every sample, UI
    logic [LANES*ADC_W-1:0] played[$];  // codes of every beat
    logic [LANES*ADC_W-1:0] expected[$];  // codes the generator predicts, with
    logic [LANES-1:0] expected_skip[$];  // lanes too near a rounding boundary
    int code_mismatches;
    int ta_end;  // first symbol after the asperity, -1 before it ends

    function new();
      pw50 = 2.0;
      amplitude = 20.0;
      noise = 0.0;
      ppm = 0.0;
      phase = 0.0;
      reference = -1;
      gain = 1.0;
      corner = 0.0;
      offset = 0.0;
      ta_tau = 500.0;
      ta_floor = 0.0;
      noise_state = 64'h9E3779B97F4A7C15;
      check_lock = 1'b0;
      lock_from = 256;
      preamble = 0;
      eq_delay = 3;
      centre = 0.0;
      tolerance = 0.1;
      mse_from = 0;
      mse_to = 0;
      mse_limit = 0.0;
      drift_from = 0;
      drift_window = 0;
      drift_limit = 0.0;
      code_mismatches = 0;
      for (int j = 0; j < 4; j++) begin
        taps[j]   = 0.0;
        target[j] = 0.0;
      end
      beats = 0;
      start_steps = 0;
      lowpass = 0.0;
      ta_end = -1;
      run_on = 0;
    endfunction

    // Written symbol k as +-1. Outside the sector the 2T preamble pattern
    // (++--) continues, so the first and last samples are clean.
    function automatic real symbol(input int k);
      bit value;
      if (k >= 0 && k < bits.size()) value = bits[k];
      else value = ((k % 4 + 4) % 4) < 2;
      return value ? 1.0 : -1.0;
    endfunction

    // Lorentzian transition response. The transition into symbol k sits at
    // k - 0.5, so an isolated symbol is centred on its own sample.
    function automatic real response(input real t);
      real sum;
      real u;
      int center;
      sum = 0.0;
      if (taps[0] != 0.0 || taps[1] != 0.0 || taps[2] != 0.0 || taps[3] != 0.0) begin
        center = $rtoi($floor(t + 0.5));
        for (int j = 0; j < 4; j++) sum += taps[j] * symbol(center - j);
        return sum;
      end
      center = $rtoi($floor(t));
      for (int k = center - REACH; k <= center + REACH; k++) begin
        u = 2.0 * (t - k + 0.5) / pw50;
        sum += 0.5 * (symbol(k) - symbol(k - 1)) / (1.0 + u * u);
      end
      return sum;
    endfunction

    // xorshift64 and Box-Muller, own state so the APB driver's use of
    // $urandom does not change the noise.
    function automatic real uniform();
      noise_state ^= noise_state << 13;
      noise_state ^= noise_state >> 7;
      noise_state ^= noise_state << 17;
      return (real'(noise_state >> 11) + 0.5) / 9007199254740992.0;
    endfunction

    function automatic real gaussian();
      real u1;
      real u2;
      u1 = uniform();
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction

    function automatic real gain_at(input int n);
      real factor;
      factor = 1.0;
      foreach (event_kind[e]) begin
        if (event_kind[e] == EVENT_GAIN && n >= event_first[e] && n <= event_last[e]) begin
          factor *= event_a[e];
        end
      end
      return factor;
    endfunction

    function automatic real phase_at(input int n);
      real shift;
      shift = 0.0;
      foreach (event_kind[e]) begin
        if (event_kind[e] == EVENT_PHASE && n >= event_first[e]) begin
          if (n >= event_last[e]) shift += event_a[e];
          else shift += event_a[e] * (n - event_first[e]) / real'(event_last[e] - event_first[e]);
        end
      end
      return shift;
    endfunction

    // Asperity: linear rise to its peak, then exponential decay until the
    // injected baseline falls below ta_floor.
    function automatic real asperity_at(input int n);
      real level;
      real total;
      total = 0.0;
      foreach (event_kind[e]) begin
        if (event_kind[e] == EVENT_ASPERITY && n >= event_first[e]) begin
          int rise;
          rise  = int'(event_b[e]);
          level = 0.0;
          if (n < event_first[e] + rise) begin
            level = event_a[e] * (n - event_first[e] + 1) / real'(rise);
          end else begin
            level = event_a[e] * $exp(-(n - event_first[e] - rise) / ta_tau);
            if (magnitude(level) < ta_floor) begin
              level = 0.0;
              if (ta_end < 0) ta_end = n;
            end
          end
          total += level;
        end
      end
      return total;
    endfunction

    // The noise is drawn for a forced sample too, so the other samples keep
    // their noise. A forced sample clips at the rail on the side of its own
    // unclipped value, as an overdriven ADC does.
    function automatic int forced_code(input int n, input int code, input real value);
      int result;
      result = code;
      foreach (event_kind[e]) begin
        if (event_kind[e] == EVENT_CODE && n >= event_first[e] && n <= event_last[e]
            && (n - event_first[e]) % ((int'(event_b[e]) < 1) ? 1 : int'(event_b[e])) == 0) begin
          result = (value >= 0.0) ? ADC_MAX : ADC_MIN;
        end
      end
      return result;
    endfunction

    // One beat of ADC codes at the unwrapped applied phase steps.
    function automatic logic [LANES*ADC_W-1:0] beat(input int index, input longint steps);
      int away;
      logic [LANES*ADC_W-1:0] codes;
      real t;
      real value;
      real alpha;
      int code;
      if (index == 0) begin
        away = 0;
        if (reference >= 0) begin
          away = int'((steps - longint'(reference)) % longint'(STEPS));
          if (away < 0) away += STEPS;
          if (away >= STEPS / 2) away -= STEPS;
        end
        start_steps = steps - longint'(away);
        lowpass = 0.0;
        phase_error.delete();
        played.delete();
        code_mismatches = 0;
        ta_end = -1;
      end
      alpha = 1.0 - $exp(-TWO_PI * corner);
      for (int lane = 0; lane < LANES; lane++) begin
        int n;
        n = LANES * index + lane;
        t = phase + n * (1.0 + ppm * 1.0e-6) + real'(steps - start_steps) / STEPS + phase_at(n);
        phase_error.push_back(t - n);
        value = amplitude * gain * gain_at(n) * response(t);
        lowpass += alpha * (value - lowpass);
        value = value - lowpass + asperity_at(n) + offset;
        if (noise != 0.0) value += noise * gaussian();
        if (value >= real'(ADC_MAX) + 0.5) code = ADC_MAX;
        else if (value < real'(ADC_MIN) - 0.5) code = ADC_MIN;
        else code = $rtoi($floor(value + 0.5));
        code = forced_code(n, code, value);
        codes[lane*ADC_W+:ADC_W] = ADC_W'(code);
      end
      played.push_back(codes);
      if (index < expected.size()) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (!expected_skip[index][lane]
              && codes[lane*ADC_W+:ADC_W] !== expected[index][lane*ADC_W+:ADC_W]) begin
            if (code_mismatches < 10) begin
              $display("HEAD %s: beat %0d lane %0d code %0d, generator predicts %0d", name, index,
                       lane, $signed(codes[lane*ADC_W+:ADC_W]),
                       $signed(expected[index][lane*ADC_W+:ADC_W]));
            end
            code_mismatches++;
          end
        end
      end
      return codes;
    endfunction
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */

endpackage
