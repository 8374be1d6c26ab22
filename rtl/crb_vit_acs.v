// Radix-4 add-compare-select with register-exchange survivors and the end-of-window decision.
module crb_vit_acs (
    clk,
    rst_n,
    vit_step,
    vit_first,
    vit_decide,
    vit_pos,
    vit_last,
    vit_bmp,
    vit_path_ok,
    vit_dec
);

  `include "crb_defs.vh"

  localparam STATES = CRB_VIT_STATES;
  localparam STATE_W = $clog2(STATES);
  localparam PREDS = 4;  // two-step paths into a state
  localparam PATHS = STATES * PREDS;
  localparam PAIR_W = CRB_VIT_BM_W + 1;  // two branch metrics
  localparam PM_W = CRB_VIT_PM_W;
  localparam SUR_W = CRB_VIT_WIN_DECIDE;
  localparam POS_W = $clog2(CRB_VIT_WIN_DECIDE / 2);  // symbol pair within the decided span

  input wire clk;
  input wire rst_n;
  input wire vit_step;
  input wire vit_first;
  input wire vit_decide;
  input wire [POS_W-1:0] vit_pos;
  input wire vit_last;
  input wire [PATHS*PAIR_W-1:0] vit_bmp;
  input wire [PATHS-1:0] vit_path_ok;
  output wire [SUR_W-1:0] vit_dec;

  genvar state;
  genvar other;
  genvar pair;

  reg [STATES*PM_W-1:0] vit_pm_q;
  reg [STATES-1:0] vit_clean_q;  // survivor uses no removed branch
  reg [STATES*SUR_W-1:0] vit_sur_q;
  reg vit_end_q;
  reg [SUR_W-1:0] vit_dec_q;

  // Metrics restart at 0 on the first step of a window.
  wire [STATES*PM_W-1:0] vit_pm_base = vit_first ? {STATES * PM_W{1'b0}} : vit_pm_q;
  wire [STATES-1:0] vit_clean_base = vit_first ? {STATES{1'b1}} : vit_clean_q;

  // ADD COMPARE SELECT
  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_state
      localparam [STATE_W-1:0] S = state;
      localparam P0 = 0 + S[2];  // predecessor two symbols back
      localparam P1 = 2 + S[2];
      localparam P2 = 4 + S[2];
      localparam P3 = 6 + S[2];

      wire [PREDS*PAIR_W-1:0] vit_pair = vit_bmp[state*PREDS*PAIR_W+:PREDS*PAIR_W];
      wire [PREDS-1:0] vit_ok = vit_path_ok[state*PREDS+:PREDS] &
                                {vit_clean_base[P3], vit_clean_base[P2], vit_clean_base[P1], vit_clean_base[P0]};

      // candidates
      wire [PM_W-1:0] vit_c0 = vit_pm_base[P0*PM_W+:PM_W] + {{(PM_W - PAIR_W) {1'b0}}, vit_pair[0*PAIR_W+:PAIR_W]};
      wire [PM_W-1:0] vit_c1 = vit_pm_base[P1*PM_W+:PM_W] + {{(PM_W - PAIR_W) {1'b0}}, vit_pair[1*PAIR_W+:PAIR_W]};
      wire [PM_W-1:0] vit_c2 = vit_pm_base[P2*PM_W+:PM_W] + {{(PM_W - PAIR_W) {1'b0}}, vit_pair[2*PAIR_W+:PAIR_W]};
      wire [PM_W-1:0] vit_c3 = vit_pm_base[P3*PM_W+:PM_W] + {{(PM_W - PAIR_W) {1'b0}}, vit_pair[3*PAIR_W+:PAIR_W]};

      // Modulo compare, b below a when (b - a) mod 4096 has its top bit set.
      wire [PM_W-1:0] vit_d10 = vit_c1 - vit_c0;
      wire [PM_W-1:0] vit_d20 = vit_c2 - vit_c0;
      wire [PM_W-1:0] vit_d30 = vit_c3 - vit_c0;
      wire [PM_W-1:0] vit_d21 = vit_c2 - vit_c1;
      wire [PM_W-1:0] vit_d31 = vit_c3 - vit_c1;
      wire [PM_W-1:0] vit_d32 = vit_c3 - vit_c2;

      // Lower index keeps a pair unless the higher one is strictly better. A
      // path that has used a removed branch anywhere in the window loses to
      // any path that has not.
      wire vit_w01 = (vit_ok[0] & ~vit_ok[1]) | (~(vit_ok[1] & ~vit_ok[0]) & ~vit_d10[PM_W-1]);
      wire vit_w02 = (vit_ok[0] & ~vit_ok[2]) | (~(vit_ok[2] & ~vit_ok[0]) & ~vit_d20[PM_W-1]);
      wire vit_w03 = (vit_ok[0] & ~vit_ok[3]) | (~(vit_ok[3] & ~vit_ok[0]) & ~vit_d30[PM_W-1]);
      wire vit_w12 = (vit_ok[1] & ~vit_ok[2]) | (~(vit_ok[2] & ~vit_ok[1]) & ~vit_d21[PM_W-1]);
      wire vit_w13 = (vit_ok[1] & ~vit_ok[3]) | (~(vit_ok[3] & ~vit_ok[1]) & ~vit_d31[PM_W-1]);
      wire vit_w23 = (vit_ok[2] & ~vit_ok[3]) | (~(vit_ok[3] & ~vit_ok[2]) & ~vit_d32[PM_W-1]);

      // One-hot select, written as a scan in index order so that exactly one
      // candidate wins even if the modulo order were not transitive.
      wire vit_sel0 = vit_w01 & vit_w02 & vit_w03;
      wire vit_sel1 = ~vit_w01 & vit_w12 & vit_w13;
      wire vit_sel2 = ((vit_w01 & ~vit_w02) | (~vit_w01 & ~vit_w12)) & vit_w23;
      wire vit_sel3 = ~(vit_sel0 | vit_sel1 | vit_sel2);

      wire [PM_W-1:0] vit_pm_next = ({PM_W{vit_sel0}} & vit_c0) | ({PM_W{vit_sel1}} & vit_c1) |
                                    ({PM_W{vit_sel2}} & vit_c2) | ({PM_W{vit_sel3}} & vit_c3);

      wire vit_clean_next = |({vit_sel3, vit_sel2, vit_sel1, vit_sel0} & vit_ok);

      wire [SUR_W-1:0] vit_sur_sel = ({SUR_W{vit_sel0}} & vit_sur_q[P0*SUR_W+:SUR_W]) |
                                     ({SUR_W{vit_sel1}} & vit_sur_q[P1*SUR_W+:SUR_W]) |
                                     ({SUR_W{vit_sel2}} & vit_sur_q[P2*SUR_W+:SUR_W]) |
                                     ({SUR_W{vit_sel3}} & vit_sur_q[P3*SUR_W+:SUR_W]);

      // Register exchange writes the two new bits at their own position, so a
      // window cut short at the sector end keeps symbol 64w at bit 0.
      wire [SUR_W-1:0] vit_sur_next;

      for (pair = 0; pair < SUR_W / 2; pair = pair + 1) begin : g_pair
        wire vit_write = vit_decide & (vit_pos == pair);

        assign vit_sur_next[2*pair]   = vit_write ? S[1] : vit_sur_sel[2*pair];
        assign vit_sur_next[2*pair+1] = vit_write ? S[0] : vit_sur_sel[2*pair+1];
      end

      // Metrics and clean flags are reset and load only on a step. An idle
      // engine sees unknown branch metrics, and a gate netlist can carry an
      // unknown metric through the restart select into the next window.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vit_pm_q[state*PM_W+:PM_W] <= {PM_W{1'b0}};
          vit_clean_q[state]         <= 1'b1;
        end else if (vit_step) begin
          vit_pm_q[state*PM_W+:PM_W] <= vit_pm_next;
          vit_clean_q[state]         <= vit_clean_next;
        end
      end

      // Survivors need no reset. The bit of every decided symbol is written at
      // its own step and only copied after that, so an unknown from the idle
      // clocks stays in bits past the end of a short window, which are never
      // output.
      always @(posedge clk) begin
        vit_sur_q[state*SUR_W+:SUR_W] <= vit_sur_next;
      end
    end
  endgenerate

  // BEST STATE
  // Metrics are ranked by their signed difference to state 0, lowest index on
  // a tie. This runs in the clock after the last step, before the next window
  // can overwrite the metrics and survivors.
  wire [STATES-1:0] vit_best;

  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_rank
      wire [  PM_W-1:0] vit_rel = vit_pm_q[state*PM_W+:PM_W] - vit_pm_q[0+:PM_W];
      wire [STATES-1:0] vit_beats;

      for (other = 0; other < STATES; other = other + 1) begin : g_other
        wire [PM_W-1:0] vit_rel_other = vit_pm_q[other*PM_W+:PM_W] - vit_pm_q[0+:PM_W];

        if (other < state) begin : g_lower
          assign vit_beats[other] = $signed(vit_rel) < $signed(vit_rel_other);
        end else begin : g_higher
          assign vit_beats[other] = $signed(vit_rel) <= $signed(vit_rel_other);
        end
      end

      assign vit_best[state] = &vit_beats;
    end
  endgenerate

  reg [SUR_W-1:0] vit_best_sur;
  integer best_index;

  always @(*) begin
    vit_best_sur = {SUR_W{1'b0}};
    for (best_index = 0; best_index < STATES; best_index = best_index + 1) begin
      vit_best_sur = vit_best_sur | ({SUR_W{vit_best[best_index]}} & vit_sur_q[best_index*SUR_W+:SUR_W]);
    end
  end

  // DECISION
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_end_q <= 1'b0;
    end else begin
      vit_end_q <= vit_step & vit_last;
    end
  end

  always @(posedge clk) begin
    if (vit_end_q) begin
      vit_dec_q <= vit_best_sur;
    end
  end

  assign vit_dec = vit_dec_q;

endmodule
