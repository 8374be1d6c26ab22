// Engine hand-over checks of the Viterbi detector.
module crb_vit_engine_sva #(
    parameter ACS_W = 104
) (
    input logic clk,
    input logic rst_n,
    input logic vit_start,
    input logic vit_wr_active,
    input logic vit_rd_active,
    input logic vit_rd_last,
    input logic vit_abort,
    input logic vit_step,
    input logic [ACS_W-1:0] vit_acs_state  // metrics and clean flags
);

  `include "crb_defs.vh"

  // A window is never given to an engine that is still taking samples or
  // has steps left to read. The final read may share the clock with the start.
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    vit_start |-> !vit_wr_active && (!vit_rd_active || vit_rd_last));

  // tight hand-over and a window dropped in its warm-up
  c_start_on_last :
  cover property (@(posedge clk) disable iff (!rst_n) vit_start && vit_rd_active && vit_rd_last);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) vit_abort);

  // ACS STATE
  // The metrics and clean flags keep their reset value until the first step
  // and change only on a step, so no idle input ever reaches them.
  localparam [ACS_W-1:0] ACS_RESET = {
    {CRB_VIT_STATES * CRB_VIT_PM_W{1'b0}}, {CRB_VIT_STATES{1'b1}}
  };

  logic stepped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped <= 1'b0;
    end else if (vit_step) begin
      stepped <= 1'b1;
    end
  end

  a_acs_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n) !stepped |-> vit_acs_state == ACS_RESET);

  a_acs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !vit_step |=> $stable(vit_acs_state));

endmodule
