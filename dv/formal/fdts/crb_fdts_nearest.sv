// Brute-force nearest tree point of a depth-2 FDTS decision in each context of the prior decisions.
module crb_fdts_nearest #(
    parameter int SAMPLE_W = 4
) (
    input  logic [SAMPLE_W-1:0] y0,            // y(n-2)
    input  logic [SAMPLE_W-1:0] y1,            // y(n-1)
    input  logic [SAMPLE_W-1:0] y2,            // y(n)
    input  logic [        31:0] target,
    input  logic [        63:0] valid_mask,    // bit ctx*8 + path
    output logic [         7:0] unique_point,  // one valid point at the least distance
    output logic [         7:0] nearest_class  // x(n-2) of that point
);

  localparam int CONTEXTS = 8;
  localparam int PATHS = 8;
  localparam int TAP_W = 8;
  // A residual is a sample less up to six tap magnitudes, so it fits two
  // bits over the wider of the sample and a tap sum.
  localparam int E_W = ((SAMPLE_W > TAP_W + 2) ? SAMPLE_W : TAP_W + 2) + 2;
  localparam int DIST_W = 2 * E_W + 2;

  typedef logic signed [E_W-1:0] residual_t;
  typedef logic signed [DIST_W-1:0] distance_t;

  function automatic residual_t sign_of(input logic bit_value);
    return bit_value ? residual_t'(1) : residual_t'(-1);
  endfunction

  residual_t f0, f1, f2, f3;
  assign f0 = residual_t'($signed(target[7:0]));
  assign f1 = residual_t'($signed(target[15:8]));
  assign f2 = residual_t'($signed(target[23:16]));
  assign f3 = residual_t'($signed(target[31:24]));

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      residual_t x3, x4, x5;
      residual_t r0, r1, r2;
      distance_t best;
      int ties;
      logic best_class;
      x3 = sign_of(ctx[0]);
      x4 = sign_of(ctx[1]);
      x5 = sign_of(ctx[2]);

      // prior-decision feedback removed from the observation
      r0 = residual_t'($signed(y0)) - (f1 * x3 + f2 * x4 + f3 * x5);
      r1 = residual_t'($signed(y1)) - (f2 * x3 + f3 * x4);
      r2 = residual_t'($signed(y2)) - f3 * x3;

      best = '0;
      ties = 0;
      best_class = 1'b0;
      for (int path = 0; path < PATHS; path++) begin
        residual_t a, b, c;
        residual_t e0, e1, e2;
        distance_t distance;
        a = sign_of(path[2]);
        b = sign_of(path[1]);
        c = sign_of(path[0]);
        e0 = r0 - f0 * a;
        e1 = r1 - (f0 * b + f1 * a);
        e2 = r2 - (f0 * c + f1 * b + f2 * a);
        distance = distance_t'(e0) * distance_t'(e0) + distance_t'(e1) * distance_t'(e1) +
            distance_t'(e2) * distance_t'(e2);
        if (valid_mask[ctx*PATHS+path]) begin
          if (ties == 0 || distance < best) begin
            best = distance;
            ties = 1;
            best_class = path[2];
          end else if (distance == best) begin
            ties = ties + 1;
          end
        end
      end

      unique_point[ctx]  = (ties == 1);
      nearest_class[ctx] = best_class;
    end
  end

endmodule
