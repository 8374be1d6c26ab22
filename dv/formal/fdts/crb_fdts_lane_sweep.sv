// Exhaustive simulation of the lane at 4-bit samples under the bound nearest-neighbor checker.
module crb_fdts_lane_sweep;

  `include "crb_defs.vh"
  `include "fdts_sweep_tables.svh"

  localparam int SAMPLE_W = 4;
  localparam int PROD_W = SAMPLE_W + CRB_TARGET_W;
  localparam int U_W = PROD_W + 1;
  localparam int VECTORS = 1 << (3 * SAMPLE_W);
  localparam int CLOCK_HALF_PS = 1562;

  logic clk;
  logic check_en;
  logic [SAMPLE_W-1:0] y0, y1, y2;
  logic [31:0] target;
  logic [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] trit;
  logic [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] base;
  logic [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] fb;
  logic [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] code;
  logic [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] ctx_enable;
  logic [63:0] valid_mask;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_PS * 1ps) clk = ~clk;
  end

  // COMMON TERMS
  logic signed [CRB_TARGET_W-1:0] f0, f1, f2;
  logic signed [U_W-1:0] u0, u1, u2;
  assign f0 = target[0*CRB_TARGET_W+:CRB_TARGET_W];
  assign f1 = target[1*CRB_TARGET_W+:CRB_TARGET_W];
  assign f2 = target[2*CRB_TARGET_W+:CRB_TARGET_W];
  assign u0 = f0 * $signed(y0) + f1 * $signed(y1) + f2 * $signed(y2);
  assign u1 = f0 * $signed(y1) + f1 * $signed(y2);
  assign u2 = f0 * $signed(y2);

  // DESIGN
  logic [CRB_FDTS_PLANES*CRB_FDTS_CTX*CRB_FDTS_CMP_W-1:0] offset;
  logic [CRB_FDTS_CTX-1:0] cond;

  crb_fdts_ctx_offset u_ctx_offset (
      .regs_fdts_fb(fb),
      .fdts_offset (offset)
  );

  crb_fdts_lane #(
      .SAMPLE_W(SAMPLE_W)
  ) u_lane (
      .clk           (clk),
      .fdts_u0       (u0),
      .fdts_u1       (u1),
      .fdts_u2       (u2),
      .fdts_offset   (offset),
      .regs_fdts_trit(trit),
      .regs_fdts_base(base),
      .regs_fdts_code(code),
      .regs_fdts_ctx (ctx_enable),
      .fdts_cond     (cond)
  );

  // SWEEP
  int failures = 0;

  task automatic run_table(
      input string name, input logic [31:0] table_target,
      input logic [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] table_trit,
      input logic [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] table_base,
      input logic [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] table_fb,
      input logic [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] table_code,
      input logic [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] table_ctx, input logic [63:0] table_valid_mask);
    int unsigned checked_before;
    @(negedge clk);
    check_en       = 1'b0;
    target         = table_target;
    trit           = table_trit;
    base           = table_base;
    fb             = table_fb;
    code           = table_code;
    ctx_enable     = table_ctx;
    valid_mask     = table_valid_mask;
    checked_before = u_lane_sva.checked;
    for (int vector = 0; vector < VECTORS; vector++) begin
      @(negedge clk);
      {y0, y1, y2} = vector[3*SAMPLE_W-1:0];
      check_en = 1'b1;
    end
    @(negedge clk);
    check_en = 1'b0;
    @(negedge clk);
    $display("fdts lane sweep %s: vectors %0d contexts %0d unique %0d", name, VECTORS,
             VECTORS * CRB_FDTS_CTX, u_lane_sva.checked - checked_before);
    if (u_lane_sva.checked == checked_before) begin
      $display("fdts lane sweep %s: FAIL, no unique nearest point", name);
      failures++;
    end
  endtask

  `define FDTS_SWEEP(name) \
    run_table(`"name`", name``_TARGET, name``_TRIT, name``_BASE, name``_FB, name``_CODE, \
              name``_CTX, name``_VALID_MASK);

  initial begin
    check_en = 1'b0;
    `include "fdts_sweep_list.svh"
    if (failures != 0) begin
      $fatal(1, "fdts lane sweep: FAIL");
    end
    $display("fdts lane sweep: PASS");
    $finish;
  end

endmodule

bind crb_fdts_lane_sweep crb_fdts_lane_sva #(
    .SAMPLE_W(SAMPLE_W)
) u_lane_sva (
    .clk       (clk),
    .check_en  (check_en),
    .y0        (y0),
    .y1        (y1),
    .y2        (y2),
    .target    (target),
    .valid_mask(valid_mask),
    .fdts_cond (cond)
);
