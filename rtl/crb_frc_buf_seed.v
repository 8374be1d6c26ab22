// Owner of a frequency seed take: the capture in progress or the held sector.
module crb_frc_buf_seed (
    clk,
    rst_n,
    live_first,
    cap_start_now,
    cap_stop,
    cap_end,
    cap_active,
    held_valid,
    tr_seed_take,
    seed_hit,
    seed_late
);

  localparam SEED_AGE_W = 4;
  localparam [SEED_AGE_W-1:0] SEED_AGE = 8;
  localparam [SEED_AGE_W-1:0] SEED_AGE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire live_first;  // first beat of a live sector
  input wire cap_start_now;
  input wire cap_stop;
  input wire cap_end;
  input wire cap_active;
  input wire held_valid;
  input wire tr_seed_take;  // the live integrator is taken as the seed now
  output wire seed_hit;  // the take belongs to the capture in progress
  output wire seed_late;  // the take belongs to the held sector

  // Timing recovery sees a sector a few clocks after it enters here and can
  // offer its seed after its last beat. A take therefore belongs to the
  // latest live sector once that has run for SEED_AGE clocks, and to the
  // live sector before it until then.
  reg [SEED_AGE_W-1:0] seed_age;  // clocks since the latest live sector started
  reg seed_latest_cap;  // the latest live sector is captured and not discarded
  reg seed_earlier_cap;  // the live sector before it is captured and not discarded

  wire [SEED_AGE_W-1:0] seed_age_now = live_first ? {SEED_AGE_W{1'b0}} : seed_age;
  wire seed_to_latest = (seed_age_now == SEED_AGE);
  wire seed_earlier_now = live_first ? seed_latest_cap : seed_earlier_cap;
  wire seed_latest_now = live_first ? cap_start_now : seed_latest_cap;
  wire seed_earlier_in_cap = cap_active && !seed_latest_now;  // the earlier sector's capture waits

  assign seed_hit = tr_seed_take && cap_active &&
      (seed_to_latest ? seed_latest_cap : seed_earlier_now && seed_earlier_in_cap);
  assign seed_late = tr_seed_take && held_valid &&
      (seed_to_latest ? seed_latest_cap && !cap_active : seed_earlier_now && !seed_earlier_in_cap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_age <= SEED_AGE;
      seed_latest_cap <= 1'b0;
      seed_earlier_cap <= 1'b0;
    end else begin
      seed_age <= seed_to_latest ? SEED_AGE : seed_age_now + SEED_AGE_ONE;
      if (live_first) begin
        seed_latest_cap  <= cap_start_now;
        seed_earlier_cap <= seed_latest_cap;
      end
      if (cap_stop && seed_latest_now) begin
        seed_latest_cap <= 1'b0;
      end
      if (cap_stop && !seed_latest_now) begin
        seed_earlier_cap <= 1'b0;
      end
      if (cap_end && seed_latest_now) begin
        seed_earlier_cap <= 1'b0;
      end
    end
  end

endmodule
