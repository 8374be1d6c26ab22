// Lookahead selection chain that resolves one beat of decisions from the conditional ones.
module crb_fdts_chain (
    fdts_cond,
    fdts_seed,
    fdts_dec,
    fdts_last
);

  `include "crb_defs.vh"

  parameter LANES = CRB_LANES;

  localparam PRIOR_W = CRB_FDTS_FB_TAPS;

  input wire [LANES*CRB_FDTS_CTX-1:0] fdts_cond;
  input wire [PRIOR_W-1:0] fdts_seed;  // {x(n-3), x(n-2), x(n-1)} before lane 0
  output wire [LANES-1:0] fdts_dec;
  output wire [PRIOR_W-1:0] fdts_last;  // seed for the next beat

  // context of lane i at [PRIOR_W*i +: PRIOR_W], past the last lane the next seed
  wire [(LANES+1)*PRIOR_W-1:0] fdts_chain_ctx;

  assign fdts_chain_ctx[PRIOR_W-1:0] = fdts_seed;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CRB_FDTS_CTX-1:0] fdts_lane_cond = fdts_cond[lane*CRB_FDTS_CTX+:CRB_FDTS_CTX];
      wire [PRIOR_W-1:0] fdts_lane_ctx = fdts_chain_ctx[lane*PRIOR_W+:PRIOR_W];

      assign fdts_dec[lane] = fdts_lane_cond[fdts_lane_ctx];
      assign fdts_chain_ctx[(lane+1)*PRIOR_W+:PRIOR_W] = {
        fdts_lane_ctx[PRIOR_W-2:0], fdts_dec[lane]
      };
    end
  endgenerate

  assign fdts_last = fdts_chain_ctx[LANES*PRIOR_W+:PRIOR_W];

endmodule
