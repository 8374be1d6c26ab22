// Head, preamp, ADC and interpolator model behind the sample bus.
module crb_head_model (
    input logic clk,
    input logic [6:0] phase_word,
    output logic [47:0] adc_data,
    output logic read_gate
);

  localparam int INTERP_DELAY = 4;
  localparam int SLEW = 16;
  localparam int HALF = 64;

  // BEAT QUEUE
  // Beats are written by the stimulus with their read gate. With the queue
  // empty the gate is low and the bus carries random codes, which the block
  // must ignore.
  typedef struct packed {
    logic gate;
    logic [47:0] codes;
  } beat_t;

  beat_t beats[$];
  int unsigned driven;

  function automatic void push(input logic gate, input logic [47:0] codes);
    beats.push_back('{gate: gate, codes: codes});
  endfunction

  function automatic int unsigned pending();
    return beats.size();
  endfunction

  function automatic void flush();
    beats.delete();
  endfunction

  initial begin
    adc_data = '0;
    read_gate = 1'b0;
    driven = 0;
  end

  always @(negedge clk) begin
    if (beats.size() != 0) begin
      beat_t beat;
      beat = beats.pop_front();
      read_gate <= beat.gate;
      adc_data <= beat.codes;
      driven <= driven + 1;
    end else begin
      read_gate <= 1'b0;
      adc_data  <= {16'($urandom()), $urandom()};
    end
  end

  // INTERPOLATOR
  // The word is applied INTERP_DELAY clocks after it leaves the port and
  // slewed the shorter way. The head model runs at a fixed sampling phase,
  // so the applied phase is only recorded.
  logic [6:0] word_delay[INTERP_DELAY];
  logic [6:0] applied_phase;
  int unsigned phase_moves;

  initial begin
    applied_phase = '0;
    phase_moves   = 0;
    for (int k = 0; k < INTERP_DELAY; k++) word_delay[k] = '0;
  end

  always @(posedge clk) begin
    logic [6:0] diff;
    int step;
    for (int k = INTERP_DELAY - 1; k > 0; k--) word_delay[k] <= word_delay[k-1];
    word_delay[0] <= phase_word;
    diff = word_delay[INTERP_DELAY-1] - applied_phase;
    step = (int'(diff) >= HALF) ? int'(diff) - 2 * HALF : int'(diff);
    if (diff == 7'(HALF)) step = HALF;
    if (step > SLEW) step = SLEW;
    if (step < -SLEW) step = -SLEW;
    if (step != 0) phase_moves <= phase_moves + 1;
    applied_phase <= applied_phase + 7'(step);
  end

endmodule
