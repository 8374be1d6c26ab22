// Clipped squared-distance branch metrics of one sample against every branch.
module crb_vit_bm (
    clk,
    vit_sample,
    vit_ideal,
    vit_bm_shift,
    vit_bm
);

  `include "crb_defs.vh"

  localparam BRANCHES = 2 * CRB_VIT_STATES;
  localparam IDEAL_W = CRB_TARGET_W + $clog2(CRB_TARGET_TAPS);  // sum of the taps
  localparam DIFF_W = IDEAL_W + 1;
  localparam WIDE_W = IDEAL_W;  // distance magnitude before saturation
  localparam MAG_W = CRB_VIT_BM_W;
  localparam SQUARE_W = 2 * MAG_W;
  localparam [CRB_VIT_BM_W-1:0] BM_MAX = {CRB_VIT_BM_W{1'b1}};

  input wire clk;
  input wire [CRB_EQ_W-1:0] vit_sample;
  input wire [BRANCHES*IDEAL_W-1:0] vit_ideal;
  input wire [CRB_VIT_SHIFT_W-1:0] vit_bm_shift;
  output wire [BRANCHES*CRB_VIT_BM_W-1:0] vit_bm;

  genvar branch;
  genvar row;

  reg [BRANCHES*MAG_W-1:0] vit_mag_s1;
  reg [BRANCHES*CRB_VIT_BM_W-1:0] vit_bm_s2;

  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_branch
      // DISTANCE
      wire [IDEAL_W-1:0] vit_branch_ideal = vit_ideal[branch*IDEAL_W+:IDEAL_W];
      wire [DIFF_W-1:0] vit_diff = {{(DIFF_W - CRB_EQ_W) {vit_sample[CRB_EQ_W-1]}}, vit_sample} -
                                   {vit_branch_ideal[IDEAL_W-1], vit_branch_ideal};
      wire [WIDE_W-1:0] vit_wide = vit_diff[DIFF_W-1] ? -vit_diff[WIDE_W-1:0] : vit_diff[WIDE_W-1:0];

      // Saturating the distance at 255 is exact, because any distance of 182
      // or more clips at every shift.
      wire [MAG_W-1:0] vit_mag = (|vit_wide[WIDE_W-1:MAG_W]) ? {MAG_W{1'b1}} : vit_wide[MAG_W-1:0];

      always @(posedge clk) begin
        vit_mag_s1[branch*MAG_W+:MAG_W] <= vit_mag;
      end

      // SQUARE, SCALE AND CLIP
      // The square is summed from one row per magnitude bit m[r]: its own
      // square at 2^(2r), and its cross term with each higher bit m[c] at
      // 2^(r+c+1), which is m[c] in place moved up by r+1. Each cross term
      // appears in one row only, which halves the partial products of a
      // general multiply.
      wire [MAG_W-1:0] vit_mag_q = vit_mag_s1[branch*MAG_W+:MAG_W];
      wire [SQUARE_W-1:0] vit_mag_wide = {{(SQUARE_W - MAG_W) {1'b0}}, vit_mag_q};
      wire [MAG_W*SQUARE_W-1:0] vit_rows;

      for (row = 0; row < MAG_W; row = row + 1) begin : g_row
        localparam [SQUARE_W-1:0] OWN = {{(SQUARE_W - 1) {1'b0}}, 1'b1} << (2 * row);
        localparam [SQUARE_W-1:0] HIGHER = {SQUARE_W{1'b1}} << (row + 1);
        wire [SQUARE_W-1:0] vit_cross = (vit_mag_wide & HIGHER) << (row + 1);

        assign vit_rows[row*SQUARE_W+:SQUARE_W] = vit_mag_q[row] ? (vit_cross | OWN) : {SQUARE_W{1'b0}};
      end

      reg [SQUARE_W-1:0] vit_square;
      integer sum_row;

      always @(*) begin
        vit_square = {SQUARE_W{1'b0}};
        for (sum_row = 0; sum_row < MAG_W; sum_row = sum_row + 1) begin
          vit_square = vit_square + vit_rows[sum_row*SQUARE_W+:SQUARE_W];
        end
      end

      wire [SQUARE_W-1:0] vit_scaled = vit_square >> vit_bm_shift;
      wire vit_clip = |vit_scaled[SQUARE_W-1:CRB_VIT_BM_W];

      always @(posedge clk) begin
        vit_bm_s2[branch*CRB_VIT_BM_W+:CRB_VIT_BM_W] <= vit_clip ? BM_MAX : vit_scaled[CRB_VIT_BM_W-1:0];
      end
    end
  endgenerate

  assign vit_bm = vit_bm_s2;

endmodule
