// Decoder stream scoreboard against the model's expected beats.
module crb_scoreboard (
    input logic clk,
    input logic rst_n,
    input logic [7:0] dec_nrz,
    input logic [7:0] dec_erasure,
    input logic dec_valid,
    input logic dec_first,
    input logic dec_last,
    input logic dec_replay,
    input logic dec_abort,
    input logic [7:0] dec_tag
);

  localparam int REPORT_LIMIT = 20;

  typedef struct packed {
    logic loose;  // data and erasures not compared
    logic [7:0] nrz;
    logic [7:0] erasure;
    logic first;
    logic last;
    logic replay;
    logic aborted;
    logic [7:0] tag;
  } beat_t;

  beat_t expected[$];
  int unsigned errors;
  int unsigned beats_seen;
  int unsigned sectors_seen;

  initial begin
    errors = 0;
    beats_seen = 0;
    sectors_seen = 0;
  end

  function automatic void push(input logic [7:0] nrz, input logic [7:0] erasure,
                               input logic [4:0] flags, input logic [7:0] tag);
    expected.push_back('{nrz: nrz, erasure: erasure, first: flags[0], last: flags[1],
                       replay: flags[2], aborted: flags[3], tag: tag, loose: flags[4]});
  endfunction

  function automatic int unsigned pending();
    return expected.size();
  endfunction

  function automatic void flush();
    expected.delete();
  endfunction

  function automatic string show(input beat_t beat);
    return $sformatf(
        "nrz %02h erasure %02h first %0b last %0b replay %0b abort %0b tag %02h%s",
        beat.nrz,
        beat.erasure,
        beat.first,
        beat.last,
        beat.replay,
        beat.aborted,
        beat.tag,
        beat.loose ? " (data not compared)" : ""
    );
  endfunction

  // COMPARE
  // The outputs are registered, so they are sampled settled on the falling
  // edge, once per clock.
  initial
    forever begin
      @(negedge clk);
      if (rst_n && dec_valid) begin
        beat_t seen;
        seen = '{
            nrz: dec_nrz,
            erasure: dec_erasure,
            first: dec_first,
            last: dec_last,
            replay: dec_replay,
            aborted: dec_abort,
            tag: dec_tag,
            loose: 1'b0
        };
        if (expected.size() == 0) begin
          if (errors < REPORT_LIMIT) begin
            $display("[%0t] SCOREBOARD: unexpected beat %s", $time, show(seen));
          end
          errors++;
        end else begin
          beat_t want;
          want = expected.pop_front();
          if (want.loose) begin
            seen.nrz = want.nrz;
            seen.erasure = want.erasure;
            seen.loose = 1'b1;
          end
          if (seen !== want) begin
            if (errors < REPORT_LIMIT) begin
              $display("[%0t] SCOREBOARD: beat %0d is %s, expected %s", $time, beats_seen, show(
                       seen), show(want));
            end
            errors++;
          end
        end
        beats_seen++;
        if (dec_last) sectors_seen++;
      end
    end

endmodule
