// Head, preamp, ADC and interpolator model behind the sample bus.
module crb_head_model (
    input logic clk,
    input logic [6:0] phase_word,
    output logic [47:0] adc_data,
    output logic read_gate
);

  import crb_head_pkg::*;

  localparam int INTERP_DELAY = 4;
  localparam int SLEW = 16;
  localparam int HALF = 64;

  head_sector sectors[$];
  head_sector building;
  head_sector started[$];  // sectors whose first beat was driven, for the monitors

  // BEAT QUEUE
  // Beats are written by the stimulus with their read gate, either as codes
  // or as a beat of a modelled sector. With the queue empty the gate is low
  // and the bus carries random codes, which the block must ignore.
  typedef struct packed {
    logic gate;
    logic [47:0] codes;
    logic modelled;
    logic [31:0] sector;
    logic [31:0] index;
  } beat_t;

  beat_t beats[$];
  int unsigned driven;

  // TRACK AFTER THE GATE
  // A sector with run_on set goes on reading its track, which holds the
  // preamble pattern past its bits, in that many idle beats after its last
  // beat. A slow disk leaves the last written symbols of such a sector
  // outside its gate.
  head_sector run_sector;
  int run_index;
  int run_left;
  int driven_sector;  // last modelled beat driven
  int driven_index;

  function automatic void push(input logic gate, input logic [47:0] codes);
    beats.push_back('{gate: gate, codes: codes, modelled: 1'b0, sector: '0, index: '0});
  endfunction

  function automatic int unsigned pending();
    return beats.size();
  endfunction

  function automatic void flush();
    beats.delete();
    started.delete();
  endfunction

  // SECTOR COMMANDS
  function automatic void open_sector(input string name);
    building = new();
    building.name = name;
  endfunction

  function automatic bit set_channel(input string key, input real value);
    if (building == null) return 1'b0;
    case (key)
      "pw50": building.pw50 = value;
      "amplitude": building.amplitude = value;
      "noise": building.noise = value;
      "ppm": building.ppm = value;
      "phase": building.phase = value;
      "reference": building.reference = int'(value);
      "gain": building.gain = value;
      "corner": building.corner = value;
      "offset": building.offset = value;
      "ta_tau": building.ta_tau = value;
      "ta_floor": building.ta_floor = value;
      "seed": building.noise_state = 64'h9E3779B97F4A7C15 ^ longint'(value);
      "lock_from": building.lock_from = int'(value);
      "preamble": building.preamble = int'(value);
      "eq_delay": building.eq_delay = int'(value);
      "centre": building.centre = value;
      "tolerance": building.tolerance = value;
      "check_lock": building.check_lock = value != 0.0;
      "mse_from": building.mse_from = int'(value);
      "mse_to": building.mse_to = int'(value);
      "mse_limit": building.mse_limit = value;
      "drift_from": building.drift_from = int'(value);
      "drift_window": building.drift_window = int'(value);
      "drift_limit": building.drift_limit = value;
      "tap0": building.taps[0] = value;
      "tap1": building.taps[1] = value;
      "tap2": building.taps[2] = value;
      "tap3": building.taps[3] = value;
      "target0": building.target[0] = value;
      "target1": building.target[1] = value;
      "target2": building.target[2] = value;
      "target3": building.target[3] = value;
      "run_on": building.run_on = int'(value);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Bits come in chunks of up to 256, bit 0 first.
  function automatic bit add_bits(input int count, input logic [255:0] chunk);
    if (building == null || count < 1 || count > 256) return 1'b0;
    for (int k = 0; k < count; k++) building.bits.push_back(chunk[k]);
    return 1'b1;
  endfunction

  function automatic bit add_event(input int kind, input int first, input int last, input real a,
                                   input real b);
    if (building == null || kind < EVENT_GAIN || kind > EVENT_CODE) return 1'b0;
    building.event_kind.push_back(kind);
    building.event_first.push_back(first);
    building.event_last.push_back(last);
    building.event_a.push_back(a);
    building.event_b.push_back(b);
    return 1'b1;
  endfunction

  function automatic bit expect_codes(input logic [47:0] codes, input logic [7:0] skip);
    if (building == null) return 1'b0;
    building.expected.push_back(codes);
    building.expected_skip.push_back(skip);
    return 1'b1;
  endfunction

  // The sector is played for ceil(bits / 8) beats with the gate high.
  function automatic bit play_sector();
    int count;
    if (building == null || building.bits.size() == 0) return 1'b0;
    count = (building.bits.size() + LANES - 1) / LANES;
    building.beats = count;
    sectors.push_back(building);
    for (int k = 0; k < count; k++) begin
      beats.push_back('{gate: 1'b1, codes: '0, modelled: 1'b1, sector: 32'(sectors.size() - 1),
                      index: 32'(k)});
    end
    building = null;
    return 1'b1;
  endfunction

  // INTERPOLATOR
  // A word that the block's register sets at one rising edge is applied to
  // the beat the block samples four edges later. The applied phase moves toward it the shorter way by at most 16
  // steps per beat and is kept unwrapped, so a turning word moves the
  // sampling instant steadily and never gains or loses a sample.
  logic [6:0] word_delay[INTERP_DELAY-1];
  logic [6:0] applied_phase;
  longint applied_steps;
  int unsigned phase_moves;

  // SAMPLED PHASE RECORD
  // Every beat driven with the gate high, in order, with the unwrapped steps
  // that sampled it. The live-record monitor finds a captured sector here by
  // its codes. Reset does not clear it, because a replay after a reset can
  // only be of a sector captured after it.
  logic [47:0] gated_codes[$];
  longint gated_steps[$];
  longint gated_clock[$];  // clock whose falling edge drove the beat
  longint clocks;  // rising edges so far

  initial begin
    adc_data = '0;
    read_gate = 1'b0;
    driven = 0;
    driven_sector = -1;
    driven_index = -1;
    applied_phase = '0;
    applied_steps = 0;
    phase_moves = 0;
    clocks = 0;
    building = null;
    run_sector = null;
    run_index = 0;
    run_left = 0;
    for (int k = 0; k < INTERP_DELAY - 1; k++) word_delay[k] = '0;
  end

  always @(posedge clk) begin
    for (int k = INTERP_DELAY - 2; k > 0; k--) word_delay[k] <= word_delay[k-1];
    word_delay[0] <= phase_word;
    clocks <= clocks + 1;
  end

  initial
    forever begin
      logic [6:0] diff;
      int step;
      @(negedge clk);
      diff = word_delay[INTERP_DELAY-2] - applied_phase;
      step = (int'(diff) >= HALF) ? int'(diff) - STEPS : int'(diff);
      if (diff == 7'(HALF)) step = HALF;
      if (step > SLEW) step = SLEW;
      if (step < -SLEW) step = -SLEW;
      if (step != 0) phase_moves++;
      applied_steps += longint'(step);
      applied_phase = applied_phase + 7'(step);

      if (beats.size() != 0) begin
        beat_t beat;
        beat = beats.pop_front();
        read_gate <= beat.gate;
        if (beat.modelled) begin
          head_sector sector;
          logic [47:0] codes;
          sector = sectors[beat.sector];
          if (beat.index == 0) started.push_back(sector);
          driven_sector = int'(beat.sector);
          driven_index = int'(beat.index);
          codes = sector.beat(int'(beat.index), applied_steps);
          adc_data <= codes;
          run_sector = sector;
          run_index = int'(beat.index) + 1;
          run_left = (run_index == sector.beats) ? sector.run_on : 0;
          gated_codes.push_back(codes);
          gated_steps.push_back(applied_steps);
          gated_clock.push_back(clocks);
        end else if (!beat.gate && run_left > 0) begin
          adc_data <= run_sector.beat(run_index, applied_steps);
          run_index++;
          run_left--;
        end else begin
          run_left = 0;
          adc_data <= beat.codes;
          if (beat.gate) begin
            gated_codes.push_back(beat.codes);
            gated_steps.push_back(applied_steps);
            gated_clock.push_back(clocks);
          end
        end
        driven <= driven + 1;
      end else begin
        read_gate <= 1'b0;
        adc_data  <= {16'($urandom()), $urandom()};
      end
    end

endmodule
