module crb_vit_sva #(
    parameter ENGINES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [13:0] eq_sb,
    input logic frc_lol_erase,
    input logic [13:0] vit_sb,
    input logic [7:0] vit_bits,
    input logic [7:0] vit_erase,
    input logic [ENGINES-1:0] vit_start
);

  `include "crb_defs.vh"

  // clocks since reset, saturating at the latency
  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else if (since_reset < CRB_VIT_LATENCY) begin
      since_reset <= since_reset + 1;
    end
  end

  // SECTOR TRACKING
  logic in_sector_in;
  logic in_sector_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sector_in  <= 1'b0;
      in_sector_out <= 1'b0;
    end else begin
      if (eq_sb[CRB_SB_VALID]) in_sector_in <= ~eq_sb[CRB_SB_EOS];
      if (vit_sb[CRB_SB_VALID]) in_sector_out <= ~vit_sb[CRB_SB_EOS];
    end
  end

  // SIDEBAND LATENCY
  // verilog_format: off
  a_sideband_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset >= CRB_VIT_LATENCY |-> vit_sb == $past(eq_sb, CRB_VIT_LATENCY));
  // verilog_format: on

  // CONTIGUOUS SECTORS
  // The input rules belong to the upstream units. They are checked here too
  // because the engine rotation is only safe when they hold.
  a_input_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_sector_in |-> eq_sb[CRB_SB_VALID] && !eq_sb[CRB_SB_SOS]);

  // clocks since the last beat of a sector, saturating at the gap
  int unsigned since_eos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_eos <= CRB_MIN_GAP;
    end else if (eq_sb[CRB_SB_VALID] && eq_sb[CRB_SB_EOS]) begin
      since_eos <= 1;
    end else if (since_eos < CRB_MIN_GAP) begin
      since_eos <= since_eos + 1;
    end
  end

  a_input_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_sb[CRB_SB_VALID] && eq_sb[CRB_SB_SOS] |-> since_eos >= CRB_MIN_GAP);

  c_min_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
    eq_sb[CRB_SB_VALID] && eq_sb[CRB_SB_SOS] && since_eos == CRB_MIN_GAP);

  a_input_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    eq_sb[CRB_SB_VALID] && !in_sector_in |-> eq_sb[CRB_SB_SOS]);

  a_output_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_sector_out |-> vit_sb[CRB_SB_VALID] && !vit_sb[CRB_SB_SOS]);

  // DECISIONS KNOWN
  logic decisions_known;

  assign decisions_known = !$isunknown({vit_bits, vit_erase});

  a_bits_known :
  assert property (@(posedge clk) disable iff (!rst_n) vit_sb[CRB_SB_VALID] |-> decisions_known);

  a_sideband_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(vit_sb));

  // ERASURE BEHIND A DECLARATION
  // A declaration with input beat i erases the beats of the newest sector
  // that started before beat i, from beat i - CRB_LOL_REACH to beat i - 1.
  // Sectors are numbered at the input modulo 256, far more than can be in
  // the unit at once.
  logic [7:0] sector_q;  // number of the newest sector at the input
  logic [255:0] declared_q;
  int unsigned declared_clock_q[256];
  int unsigned clock_q;
  logic [7:0] sector_line_q[CRB_VIT_LATENCY];  // sector of each beat in the unit

  wire input_start = eq_sb[CRB_SB_VALID] && eq_sb[CRB_SB_SOS];
  wire [7:0] sector_in = input_start ? sector_q + 8'd1 : sector_q;
  wire [7:0] sector_out = sector_line_q[CRB_VIT_LATENCY-1];
  wire [31:0] declared_after = declared_clock_q[sector_out] - (clock_q - CRB_VIT_LATENCY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_q <= '0;
      declared_q <= '0;
      clock_q <= 0;
      for (int k = 0; k < CRB_VIT_LATENCY; k++) sector_line_q[k] <= '0;
    end else begin
      clock_q <= clock_q + 1;
      sector_line_q[0] <= sector_in;
      for (int k = 1; k < CRB_VIT_LATENCY; k++) sector_line_q[k] <= sector_line_q[k-1];
      if (input_start) begin
        sector_q <= sector_in;
        declared_q[sector_in] <= 1'b0;
      end
      if (frc_lol_erase) begin
        declared_q[sector_q] <= 1'b1;
        declared_clock_q[sector_q] <= clock_q;
      end
    end
  end

  // verilog_format: off
  a_lol_erase_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset >= CRB_VIT_LATENCY && vit_sb[CRB_SB_VALID] && declared_q[sector_out] &&
    declared_after >= 1 && declared_after <= CRB_LOL_REACH |-> vit_erase == '1);
  // verilog_format: on

  c_lol_erase_back :
  cover property (@(posedge clk) disable iff (!rst_n)
    since_reset >= CRB_VIT_LATENCY && vit_sb[CRB_SB_VALID] && declared_q[sector_out] &&
    declared_after == CRB_LOL_REACH);

  // ROTATION
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vit_start));

endmodule

bind crb_vit crb_vit_sva #(
    .ENGINES(ENGINES)
) u_crb_vit_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_sb        (eq_sb),
    .frc_lol_erase(frc_lol_erase),
    .vit_sb       (vit_sb),
    .vit_bits     (vit_bits),
    .vit_erase    (vit_erase),
    .vit_start    (vit_start)
);

bind crb_vit_engine crb_vit_engine_sva #(
    .ACS_W($bits({u_acs.vit_pm_q, u_acs.vit_clean_q}))
) u_crb_vit_engine_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .vit_start    (vit_start),
    .vit_wr_active(vit_wr_active),
    .vit_rd_active(vit_rd_active),
    .vit_rd_last  (vit_rd_last),
    .vit_abort    (vit_abort),
    .vit_step     (vit_step_s4),
    .vit_acs_state({u_acs.vit_pm_q, u_acs.vit_clean_q})
);
