// Timing lock and loss-of-lock detector on the averaged loop error and decision-error swing.
module crb_tr_lock (
    clk,
    rst_n,
    lock_start,
    lock_sample,
    lock_tracking,
    lock_coast,
    lock_disarm,
    lock_limit,
    lock_blw_on,
    lock_mag,
    lock_swing,
    lock_level,
    lock_flagged,
    regs_tr_lock,
    lock_lol_threshold,
    tr_lock,
    tr_lol,
    lock_armed
);

  `include "crb_defs.vh"

  localparam AVG_FRAC = 4;
  localparam AVG_W = CRB_TR_MAG_W + AVG_FRAC + 1;
  localparam COUNT_MAX = (1 << CRB_TR_LOCK_COUNT_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire lock_start;
  input wire lock_sample;
  input wire lock_tracking;
  input wire lock_coast;
  input wire lock_disarm;
  input wire lock_limit;
  input wire lock_blw_on;  // baseline loop of the pass enabled
  input wire [CRB_TR_MAG_W-1:0] lock_mag;
  input wire [CRB_TR_SUM_W-1:0] lock_swing;
  input wire [CRB_TR_SUM_W-1:0] lock_level;
  input wire lock_flagged;
  input wire [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  input wire [CRB_TR_MAG_W-1:0] lock_lol_threshold;
  output reg tr_lock;
  output reg tr_lol;
  output wire lock_armed;

  wire [CRB_TR_MAG_W-1:0] lock_threshold = regs_tr_lock[CRB_TR_MAG_W-1:0];
  wire [CRB_TR_LOCK_COUNT_W-1:0] lock_count_min =
      regs_tr_lock[CRB_TR_LOCK_COUNT_LSB+:CRB_TR_LOCK_COUNT_W];

  // ERROR AVERAGE
  // A first-order average over about sixteen samples, with four fraction bits.
  reg [AVG_W-1:0] lock_avg_q;
  wire [AVG_W-1:0] lock_mag_ext = {1'b0, lock_mag, {AVG_FRAC{1'b0}}};
  wire [AVG_W-1:0] lock_diff = lock_mag_ext - lock_avg_q;
  wire [AVG_W-1:0] lock_avg_next = lock_avg_q + $unsigned($signed(lock_diff) >>> AVG_FRAC);
  wire [CRB_TR_MAG_W-1:0] lock_mean = lock_avg_next[AVG_FRAC+:CRB_TR_MAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_avg_q <= {AVG_W{1'b0}};
    end else if (lock_start) begin
      lock_avg_q <= {AVG_W{1'b0}};
    end else if (lock_sample) begin
      lock_avg_q <= lock_avg_next;
    end
  end

  // LOCK
  reg [CRB_TR_LOCK_COUNT_W-1:0] lock_count_q;
  wire lock_good = (lock_mean <= lock_threshold);
  wire [CRB_TR_LOCK_COUNT_W-1:0] lock_count_next = !lock_good ? {CRB_TR_LOCK_COUNT_W{1'b0}} :
      (lock_count_q == COUNT_MAX[CRB_TR_LOCK_COUNT_W-1:0]) ? lock_count_q : lock_count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_count_q <= {CRB_TR_LOCK_COUNT_W{1'b0}};
      tr_lock <= 1'b0;
    end else if (lock_start) begin
      lock_count_q <= {CRB_TR_LOCK_COUNT_W{1'b0}};
      tr_lock <= 1'b0;
    end else if (lock_sample) begin
      lock_count_q <= lock_count_next;
      tr_lock <= lock_good && (lock_count_next >= lock_count_min);
    end
  end

  // LOSS OF LOCK
  // Raised once per sector and held until the next sector starts. The error
  // threshold is armed only once tracking errors alone have kept the average
  // at or below half the lock threshold for twice the lock count. A loop that
  // pulls in a large frequency offset dips below the lock threshold for a
  // while before it settles, and must not arm on that dip. A timing freeze
  // restarts the count but leaves an armed threshold armed, so a slip inside
  // the coast is still declared once the loop comes out. An asperity beat
  // disarms it, because the baseline error of the tail raises the average
  // with the phase still right. The swing rule below stays armed and covers
  // a slip in the tail.
  localparam ARM_COUNT_W = CRB_TR_LOCK_COUNT_W + 1;
  localparam ARM_COUNT_MAX = (1 << ARM_COUNT_W) - 1;

  reg [ARM_COUNT_W-1:0] lol_count_q;
  reg lol_armed_q;
  wire lol_arm_good = (lock_mean <= {1'b0, lock_threshold[CRB_TR_MAG_W-1:1]});
  wire [ARM_COUNT_W-1:0] lol_count_min = {lock_count_min, 1'b0};
  wire [ARM_COUNT_W-1:0] lol_count_next = !lol_arm_good ? {ARM_COUNT_W{1'b0}} :
      (lol_count_q == ARM_COUNT_MAX[ARM_COUNT_W-1:0]) ? lol_count_q : lol_count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_count_q <= {ARM_COUNT_W{1'b0}};
      lol_armed_q <= 1'b0;
    end else if (lock_start) begin
      lol_count_q <= {ARM_COUNT_W{1'b0}};
      lol_armed_q <= 1'b0;
    end else if (lock_disarm) begin
      lol_count_q <= {ARM_COUNT_W{1'b0}};
      lol_armed_q <= 1'b0;
    end else if (lock_coast) begin
      lol_count_q <= {ARM_COUNT_W{1'b0}};
    end else if (lock_sample && lock_tracking) begin
      lol_count_q <= lol_count_next;
      if (lol_arm_good && lol_count_next >= lol_count_min) begin
        lol_armed_q <= 1'b1;
      end
    end
  end

  assign lock_armed = lol_armed_q;

  // DECISION-ERROR SWING
  // Near a half-UI offset M stays low while the decisions are wrong, and the
  // swing of the decision error shows it at once. The level average L holds
  // while the rule is armed, so a gain loss that drives the ideal samples to
  // zero does not shrink the reference. Flagged and asperity beats are not
  // judged and restart the count, but leave the rule armed. The count rises
  // with each judged error above 7/16 L and falls with each one below, so a
  // swing that hovers near the threshold still builds up, and the count of
  // 16 lets a fault that is flagged a few beats late clear it first. The
  // tail of an asperity upsets the decisions for up to about 50 errors with
  // the phase right, and for longer with the baseline loop off, so the rule
  // does not declare in that window. The count goes on inside it, so a step
  // in the tail is declared at the first error after it. A threshold of
  // 0xFFFF, which M can never pass, turns this rule off too.
  localparam SWING_FRAC = 2;
  localparam SWING_AVG_W = CRB_TR_SUM_W + SWING_FRAC + 1;
  localparam LEVEL_AVG_W = CRB_TR_SUM_W + AVG_FRAC + 1;
  localparam CMP_W = LEVEL_AVG_W + 4;
  localparam RUN_W = 5;
  localparam [RUN_W-1:0] RUN_MIN = 16;
  localparam TAIL_W = 7;
  localparam [TAIL_W-1:0] TAIL_ERRORS_BLW = 50;
  localparam [TAIL_W-1:0] TAIL_ERRORS_OPEN = 96;

  reg [SWING_AVG_W-1:0] swing_avg_q;
  reg [LEVEL_AVG_W-1:0] level_avg_q;
  reg [ARM_COUNT_W-1:0] swing_count_q;
  reg swing_armed_q;
  reg [RUN_W-1:0] swing_run_q;
  reg [TAIL_W-1:0] tail_count_q;  // tracking errors since the last asperity error
  wire swing_skipped = lock_sample & lock_tracking & (lock_flagged | lock_disarm);
  wire swing_judged = lock_sample & lock_tracking & ~lock_flagged & ~lock_disarm;

  wire [SWING_AVG_W-1:0] swing_ext = {1'b0, lock_swing, {SWING_FRAC{1'b0}}};
  wire [SWING_AVG_W-1:0] swing_diff = swing_ext - swing_avg_q;
  wire [SWING_AVG_W-1:0] swing_avg_next = swing_avg_q + $unsigned(
      $signed(swing_diff) >>> SWING_FRAC
  );
  wire [LEVEL_AVG_W-1:0] level_ext = {1'b0, lock_level, {AVG_FRAC{1'b0}}};
  wire [LEVEL_AVG_W-1:0] level_diff = level_ext - level_avg_q;
  wire [LEVEL_AVG_W-1:0] level_avg_next = level_avg_q + $unsigned($signed(level_diff) >>> AVG_FRAC);
  wire [LEVEL_AVG_W-1:0] level_used = swing_armed_q ? level_avg_q : level_avg_next;

  // Declared at 16 S > 7 L and armed at 4 S <= L, with the fraction bits.
  // The count moves only while L holds, so 7 L is formed from the register,
  // which keeps the level update off the declaration path.
  wire [CMP_W-1:0] swing_64 = {swing_avg_next, 6'b0};
  wire [CMP_W-1:0] swing_16 = {2'b0, swing_avg_next, 4'b0};
  wire [CMP_W-1:0] level_1 = {4'b0, level_used};
  wire [CMP_W-1:0] level_7 = {1'b0, level_avg_q, 3'b0} - {4'b0, level_avg_q};
  wire swing_high = swing_64 > level_7;
  wire swing_low = swing_16 <= level_1;
  wire [ARM_COUNT_W-1:0] swing_count_next = !swing_low ? {ARM_COUNT_W{1'b0}} :
      (swing_count_q == ARM_COUNT_MAX[ARM_COUNT_W-1:0]) ? swing_count_q : swing_count_q + 1'b1;
  wire swing_requalified = swing_low && (swing_count_next >= lol_count_min);
  wire [TAIL_W-1:0] tail_errors = lock_blw_on ? TAIL_ERRORS_BLW : TAIL_ERRORS_OPEN;
  wire swing_tail = (tail_count_q < tail_errors);
  wire [RUN_W-1:0] swing_run_next = swing_high ?
      ((swing_run_q == RUN_MIN) ? RUN_MIN : swing_run_q + 1'b1) :
      ((swing_run_q == {RUN_W{1'b0}}) ? {RUN_W{1'b0}} : swing_run_q - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swing_avg_q <= {SWING_AVG_W{1'b0}};
      level_avg_q <= {LEVEL_AVG_W{1'b0}};
    end else if (lock_start) begin
      swing_avg_q <= {SWING_AVG_W{1'b0}};
      level_avg_q <= {LEVEL_AVG_W{1'b0}};
    end else if (swing_judged) begin
      swing_avg_q <= swing_avg_next;
      level_avg_q <= level_used;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swing_count_q <= {ARM_COUNT_W{1'b0}};
      swing_armed_q <= 1'b0;
      swing_run_q   <= {RUN_W{1'b0}};
    end else if (lock_start) begin
      swing_count_q <= {ARM_COUNT_W{1'b0}};
      swing_armed_q <= 1'b0;
      swing_run_q   <= {RUN_W{1'b0}};
    end else if (lock_coast || swing_skipped) begin
      swing_count_q <= {ARM_COUNT_W{1'b0}};
      swing_run_q   <= {RUN_W{1'b0}};
    end else if (swing_judged) begin
      swing_count_q <= swing_count_next;
      swing_run_q   <= swing_armed_q ? swing_run_next : {RUN_W{1'b0}};
      if (swing_requalified) begin
        swing_armed_q <= 1'b1;
      end
    end
  end

  // ASPERITY TAIL
  // The count starts at its end, so a sector without an asperity is
  // judged outside the window throughout.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_count_q <= TAIL_ERRORS_OPEN;
    end else if (lock_start) begin
      tail_count_q <= TAIL_ERRORS_OPEN;
    end else if (lock_disarm) begin
      tail_count_q <= {TAIL_W{1'b0}};
    end else if (lock_sample && lock_tracking && swing_tail) begin
      tail_count_q <= tail_count_q + 1'b1;
    end
  end

  wire lol_error = lock_sample & lock_tracking & lol_armed_q & ~lock_disarm &
      (lock_mean > lock_lol_threshold);
  wire lol_swing = swing_judged & swing_armed_q & ~swing_tail & ~(&lock_lol_threshold) &
      (swing_run_next == RUN_MIN);
  wire lol_late = lock_limit & ~tr_lock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_lol <= 1'b0;
    end else if (lock_start) begin
      tr_lol <= 1'b0;
    end else if (lol_error || lol_swing || lol_late) begin
      tr_lol <= 1'b1;
    end
  end

endmodule
