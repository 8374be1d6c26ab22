// Sideband delay line of the main detector with per-beat erasure marking.
module crb_vit_erase #(
    parameter STAGES = 66
) (
    clk,
    rst_n,
    vit_sb_s1,
    vit_index_s1,
    vit_lol_s1,
    vit_guard,
    vit_sb_dly,
    vit_erase_dly
);

  `include "crb_defs.vh"

  localparam GUARD_MAX = (1 << CRB_GUARD_W) - 1;
  localparam ENTRY_W = CRB_SB_W + 1;  // sideband and erase flag
  localparam SINCE_W = $clog2(STAGES + 1);
  localparam [SINCE_W-1:0] SINCE_MAX = STAGES;

  input wire clk;
  input wire rst_n;
  input wire [CRB_SB_W-1:0] vit_sb_s1;
  input wire [CRB_GUARD_W-1:0] vit_index_s1;  // beat in sector, saturating
  input wire vit_lol_s1;  // loss of lock declared, erase the sector ahead
  input wire [CRB_GUARD_W-1:0] vit_guard;  // guard of the sector at the input
  output wire [CRB_SB_W-1:0] vit_sb_dly;
  output wire vit_erase_dly;

  genvar stage;

  wire vit_valid = vit_sb_s1[CRB_SB_VALID];
  wire vit_sos = vit_sb_s1[CRB_SB_SOS];
  wire vit_fault = vit_valid & vit_sb_s1[CRB_SB_FAULT];

  // GUARD AFTER A FAULT
  reg [CRB_GUARD_W-1:0] vit_after_q;  // later beats still to erase

  wire vit_after = vit_valid & ~vit_sos & (vit_after_q != {CRB_GUARD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_after_q <= {CRB_GUARD_W{1'b0}};
    end else if (vit_fault) begin
      vit_after_q <= vit_guard;
    end else if (~vit_valid | vit_sos) begin
      vit_after_q <= {CRB_GUARD_W{1'b0}};
    end else if (vit_after) begin
      vit_after_q <= vit_after_q - 1'b1;
    end
  end

  // NEWEST SECTOR IN THE LINE
  // Stage of the last first beat that entered, saturating past the line.
  reg [SINCE_W-1:0] vit_since_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_since_q <= SINCE_MAX;
    end else if (vit_valid & vit_sos) begin
      vit_since_q <= {SINCE_W{1'b0}};
    end else if (vit_since_q != SINCE_MAX) begin
      vit_since_q <= vit_since_q + 1'b1;
    end
  end

  // DELAY LINE
  // A fault marks the beats already in the line back to the guard, never
  // past the start of its own sector. A declaration belongs to the newest
  // sector whose first beat is already in the line, also when the beat
  // entering with it starts the next sector, and marks every beat of that
  // sector in the line.
  reg [STAGES*ENTRY_W-1:0] vit_line_q;

  wire [SINCE_W-1:0] vit_lol_reach = vit_since_q + 1'b1;  // stage of that first beat after the shift

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_line_q[0+:ENTRY_W] <= {ENTRY_W{1'b0}};
    end else begin
      vit_line_q[0+:ENTRY_W] <= {vit_fault | vit_after, vit_sb_s1};
    end
  end

  generate
    for (stage = 1; stage < STAGES; stage = stage + 1) begin : g_stage
      localparam [SINCE_W-1:0] STAGE = stage;
      wire [ENTRY_W-1:0] vit_prev = vit_line_q[(stage-1)*ENTRY_W+:ENTRY_W];
      wire vit_lol_mark = vit_lol_s1 & (STAGE <= vit_lol_reach);
      wire vit_mark;

      if (stage <= GUARD_MAX) begin : g_mark
        assign vit_mark = (vit_fault & (stage <= vit_guard) & (stage <= vit_index_s1)) | vit_lol_mark;
      end else begin : g_nomark
        assign vit_mark = vit_lol_mark;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          vit_line_q[stage*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else begin
          vit_line_q[stage*ENTRY_W+:ENTRY_W] <= {vit_prev[ENTRY_W-1] | vit_mark, vit_prev[CRB_SB_W-1:0]};
        end
      end
    end
  endgenerate

  assign vit_sb_dly    = vit_line_q[(STAGES-1)*ENTRY_W+:CRB_SB_W];
  assign vit_erase_dly = vit_line_q[(STAGES-1)*ENTRY_W+CRB_SB_W];

endmodule
