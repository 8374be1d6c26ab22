// Sync mark search over the eight candidate end positions of each beat.
module crb_sync_search (
    clk,
    rst_n,
    vit_bits,
    vit_sb,
    regs_sync_pattern,
    regs_sync_len,
    regs_sync_tol,
    regs_alt_sync_tol,
    regs_sync_win_start,
    regs_sync_win_len,
    sync_match_s2,
    sync_beat_s2
);

  `include "crb_defs.vh"

  localparam HIST_W = CRB_SYNC_PAT_W - 1;  // bits kept from earlier beats
  localparam SPAN_W = HIST_W + CRB_LANES;
  localparam GROUP_W = 8;  // bits per first-stage popcount
  localparam GROUPS = CRB_SYNC_PAT_W / GROUP_W;
  localparam GROUP_CNT_W = $clog2(GROUP_W) + 1;
  localparam CNT_W = GROUP_CNT_W + $clog2(GROUPS);  // up to a whole pattern of differences
  localparam PAIR_CNT_W = 2;
  localparam QUAD_CNT_W = 3;
  localparam LANE_W = $clog2(CRB_LANES);
  localparam BEAT_W = CRB_SYNC_WIN_W - LANE_W;
  localparam BEAT_CNT_W = BEAT_W + 1;  // top bit marks symbols past the index range
  localparam WIN_END_W = CRB_SYNC_WIN_W + 1;
  localparam [CRB_SYNC_LEN_W-1:0] LEN_MAX = CRB_SYNC_PAT_W;
  localparam [BEAT_CNT_W-1:0] BEAT_ONE = 1;
  localparam [BEAT_CNT_W-1:0] BEAT_LIMIT = 1 << BEAT_W;

  input wire clk;
  input wire rst_n;
  input wire [CRB_LANES-1:0] vit_bits;
  input wire [CRB_SB_W-1:0] vit_sb;
  input wire [CRB_SYNC_PAT_W-1:0] regs_sync_pattern;
  input wire [CRB_SYNC_LEN_W-1:0] regs_sync_len;
  input wire [CRB_SYNC_TOL_W-1:0] regs_sync_tol;
  input wire [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol;
  input wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_start;
  input wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_len;
  output reg [CRB_LANES-1:0] sync_match_s2;  // a mark ends on this lane
  output reg [BEAT_W-1:0] sync_beat_s2;  // beat index within the sector

  genvar bit_index;
  genvar lane;
  genvar group;

  // PATTERN SETTINGS
  // The pattern is reversed so that bit k lines up with the symbol k places
  // before the candidate end. Settings only change between sectors, so one
  // register stage here costs nothing.
  reg [CRB_SYNC_PAT_W-1:0] sync_pat_rev;
  reg [CRB_SYNC_PAT_W-1:0] sync_pat_mask;
  reg [CRB_SYNC_LEN_W-1:0] sync_len;
  reg [CRB_SYNC_WIN_W-1:0] sync_win_start;
  reg [WIN_END_W-1:0] sync_win_end;

  wire [CRB_SYNC_PAT_W-1:0] sync_pat_flip;
  wire [CRB_SYNC_LEN_W-1:0] sync_len_clamp = (regs_sync_len > LEN_MAX) ? LEN_MAX : regs_sync_len;
  wire [CRB_SYNC_LEN_W-1:0] sync_pat_shift = LEN_MAX - sync_len_clamp;

  generate
    for (bit_index = 0; bit_index < CRB_SYNC_PAT_W; bit_index = bit_index + 1) begin : g_flip
      assign sync_pat_flip[bit_index] = regs_sync_pattern[CRB_SYNC_PAT_W-1-bit_index];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_pat_rev <= {CRB_SYNC_PAT_W{1'b0}};
      sync_pat_mask <= {CRB_SYNC_PAT_W{1'b0}};
      sync_len <= {CRB_SYNC_LEN_W{1'b0}};
      sync_win_start <= {CRB_SYNC_WIN_W{1'b0}};
      sync_win_end <= {WIN_END_W{1'b0}};
    end else begin
      sync_pat_rev <= sync_pat_flip >> sync_pat_shift;
      sync_pat_mask <= {CRB_SYNC_PAT_W{1'b1}} >> sync_pat_shift;
      sync_len <= sync_len_clamp;
      sync_win_start <= regs_sync_win_start;
      sync_win_end <= {1'b0, regs_sync_win_start} + {1'b0, regs_sync_win_len};
    end
  end

  // BEAT INDEX AND HISTORY
  reg [BEAT_CNT_W-1:0] sync_beat_cnt;
  reg [HIST_W-1:0] sync_hist;  // newest symbol at bit 0
  wire [SPAN_W-1:0] sync_span;  // newest symbol at bit 0

  wire sync_in_valid = vit_sb[CRB_SB_VALID];
  wire [BEAT_CNT_W-1:0] sync_beat_idx = vit_sb[CRB_SB_SOS] ? {BEAT_CNT_W{1'b0}} : sync_beat_cnt;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_span
      assign sync_span[lane] = vit_bits[CRB_LANES-1-lane];
    end
  endgenerate
  assign sync_span[SPAN_W-1:CRB_LANES] = sync_hist;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_beat_cnt <= {BEAT_CNT_W{1'b0}};
    end else if (sync_in_valid && (sync_beat_idx != BEAT_LIMIT)) begin
      sync_beat_cnt <= sync_beat_idx + BEAT_ONE;
    end else if (sync_in_valid) begin
      sync_beat_cnt <= BEAT_LIMIT;
    end
  end

  // Only candidates whose whole pattern lies inside the sector are used, so
  // history from an earlier sector never reaches a match.
  always @(posedge clk) begin
    if (sync_in_valid) begin
      sync_hist <= sync_span[HIST_W-1:0];
    end
  end

  // Adder tree over eight bits
  function automatic [GROUP_CNT_W-1:0] sync_count8;
    input [GROUP_W-1:0] bits;
    reg [PAIR_CNT_W-1:0] pair0, pair1, pair2, pair3;
    reg [QUAD_CNT_W-1:0] quad0, quad1;
    begin
      pair0 = {1'b0, bits[0]} + {1'b0, bits[1]};
      pair1 = {1'b0, bits[2]} + {1'b0, bits[3]};
      pair2 = {1'b0, bits[4]} + {1'b0, bits[5]};
      pair3 = {1'b0, bits[6]} + {1'b0, bits[7]};
      quad0 = {1'b0, pair0} + {1'b0, pair1};
      quad1 = {1'b0, pair2} + {1'b0, pair3};
      sync_count8 = {1'b0, quad0} + {1'b0, quad1};
    end
  endfunction

  // STAGE 1 TOLERANCE AND BEAT
  reg [CRB_SYNC_TOL_W-1:0] sync_tol_s1;
  reg [BEAT_W-1:0] sync_beat_s1;

  always @(posedge clk) begin
    sync_beat_s1 <= sync_beat_idx[BEAT_W-1:0];
    sync_beat_s2 <= sync_beat_s1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_tol_s1 <= {CRB_SYNC_TOL_W{1'b0}};
    end else begin
      sync_tol_s1 <= vit_sb[CRB_SB_REPLAY] ? regs_alt_sync_tol : regs_sync_tol;
    end
  end

  // CANDIDATES
  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_lane
      localparam [LANE_W-1:0] LANE_INDEX = lane;

      wire [CRB_SYNC_PAT_W-1:0] sync_diff = sync_span[CRB_LANES-1-lane+:CRB_SYNC_PAT_W]
          ^ sync_pat_rev;
      wire [CRB_SYNC_WIN_W-1:0] sync_symbol = {sync_beat_idx[BEAT_W-1:0], LANE_INDEX};
      wire [WIN_END_W-1:0] sync_symbol_next = {1'b0, sync_symbol} + 1'b1;
      wire sync_cand = sync_in_valid && !sync_beat_idx[BEAT_W]
          && (sync_symbol_next >= {{(WIN_END_W-CRB_SYNC_LEN_W){1'b0}}, sync_len})
          && (sync_symbol >= sync_win_start)
          && ({1'b0, sync_symbol} < sync_win_end);

      // Stage 1: differences counted in groups of eight
      reg [GROUP_CNT_W-1:0] sync_group_cnt_s1[0:GROUPS-1];
      reg sync_cand_s1;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        always @(posedge clk) begin
          sync_group_cnt_s1[group] <= sync_count8(
              sync_diff[group*GROUP_W+:GROUP_W] & sync_pat_mask[group*GROUP_W+:GROUP_W]);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_cand_s1 <= 1'b0;
        end else begin
          sync_cand_s1 <= sync_cand;
        end
      end

      // Stage 2: total against the tolerance
      // The total is one bit wider than a sum of two groups, so that a
      // complemented 32-bit mark counts 32 and does not wrap to a match.
      wire [CNT_W-1:0] sync_total =
          ({{(CNT_W - GROUP_CNT_W) {1'b0}}, sync_group_cnt_s1[0]} +
           {{(CNT_W - GROUP_CNT_W) {1'b0}}, sync_group_cnt_s1[1]}) +
          ({{(CNT_W - GROUP_CNT_W) {1'b0}}, sync_group_cnt_s1[2]} +
           {{(CNT_W - GROUP_CNT_W) {1'b0}}, sync_group_cnt_s1[3]});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_match_s2[lane] <= 1'b0;
        end else begin
          sync_match_s2[lane] <= sync_cand_s1
              && (sync_total <= {{(CNT_W-CRB_SYNC_TOL_W){1'b0}}, sync_tol_s1});
        end
      end
    end
  endgenerate

endmodule
