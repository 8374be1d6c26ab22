// Bound checkers of the tentative detector: stream timing and the lane's nearest-neighbor property.
module crb_fdts_sva #(
    parameter int LANES = 8,
    parameter int EQ_W  = 8,
    parameter int ERR_W = 9,
    parameter int SB_W  = 13
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [ LANES*EQ_W-1:0] eq_data,
    input logic [       SB_W-1:0] eq_sb,
    input logic [      LANES-1:0] fdts_dec,
    input logic [ LANES*EQ_W-1:0] fdts_ideal,
    input logic [LANES*ERR_W-1:0] fdts_err,
    input logic [ LANES*EQ_W-1:0] fdts_eq,
    input logic [       SB_W-1:0] fdts_sb
);

  `include "crb_defs.vh"

  // Clocks since reset, saturating once the pipeline holds only post-reset beats.
  int unsigned settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 0;
    end else if (settled < CRB_FDTS_LATENCY) begin
      settled <= settled + 1;
    end
  end

  wire full = (settled >= CRB_FDTS_LATENCY);

  // LATENCY
  a_sb_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      full |-> fdts_sb == $past(eq_sb, CRB_FDTS_LATENCY));

  a_eq_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      full |-> fdts_eq == $past(eq_data, CRB_FDTS_LATENCY));

  // KNOWN OUTPUTS
  a_dec_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdts_sb[CRB_SB_VALID] |-> !$isunknown(fdts_dec));

  a_ideal_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdts_sb[CRB_SB_VALID] |-> !$isunknown({fdts_ideal, fdts_err}));

  // CONTIGUOUS SECTORS
  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_sb[CRB_SB_VALID] && !eq_sb[CRB_SB_EOS] |=> eq_sb[CRB_SB_VALID]);

  a_in_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_sb[CRB_SB_VALID] && !eq_sb[CRB_SB_SOS] |->
      $past(eq_sb[CRB_SB_VALID]) && !$past(eq_sb[CRB_SB_EOS]));

  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      fdts_sb[CRB_SB_VALID] && !fdts_sb[CRB_SB_EOS] |=> fdts_sb[CRB_SB_VALID]);

  a_out_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      full && fdts_sb[CRB_SB_VALID] && !fdts_sb[CRB_SB_SOS] |->
      $past(fdts_sb[CRB_SB_VALID]) && !$past(fdts_sb[CRB_SB_EOS]));

endmodule

// Lane check: where the nearest valid tree point is unique, the lane's
// conditional decision for that context is its x(n-2), one clock later.
/* verilator lint_off DECLFILENAME */
module crb_fdts_lane_sva #(
    parameter int SAMPLE_W = 4
) (
    input logic                clk,
    input logic                check_en,    // tables stay put through the next clock
    input logic [SAMPLE_W-1:0] y0,          // y(n-2)
    input logic [SAMPLE_W-1:0] y1,          // y(n-1)
    input logic [SAMPLE_W-1:0] y2,          // y(n)
    input logic [        31:0] target,
    input logic [        63:0] valid_mask,
    input logic [         7:0] fdts_cond
);

  logic [7:0] unique_point;
  logic [7:0] nearest_class;
  int unsigned checked;

  crb_fdts_nearest #(
      .SAMPLE_W(SAMPLE_W)
  ) u_nearest (
      .y0           (y0),
      .y1           (y1),
      .y2           (y2),
      .target       (target),
      .valid_mask   (valid_mask),
      .unique_point (unique_point),
      .nearest_class(nearest_class)
  );

  for (genvar ctx = 0; ctx < 8; ctx++) begin : g_ctx
    a_nearest :
    assert property (@(posedge clk)
        check_en && unique_point[ctx] |=> fdts_cond[ctx] == $past(nearest_class[ctx]));
  end

  // unique cases seen, read by the harness to show the check was not vacuous
  initial checked = 0;

  always @(posedge clk) begin
    if (check_en) begin
      checked <= checked + $countones(unique_point);
    end
  end

endmodule
/* verilator lint_on DECLFILENAME */
