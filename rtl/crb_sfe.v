// Sample front end with input select, offset and baseline removal, digital gain and beat measures.
module crb_sfe (
    clk,
    rst_n,
    frc_adc_data,
    frc_rpl_data,
    frc_sb,
    regs_fe_gain,
    regs_fe_offset,
    regs_alt_fe_gain,
    regs_alt_fe_offset,
    regs_fe_agc,
    regs_alt_fe_agc,
    regs_fe_blw,
    regs_alt_fe_blw,
    frc_freeze,
    frc_ta_mode,
    fdts_err,
    fdts_ideal,
    fdts_sb,
    sfe_data,
    sfe_sb,
    sfe_fullscale,
    sfe_envelope,
    sfe_baseline,
    sfe_gain,
    sfe_blw
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam LOOP_CTRL_W = 9;  // step shift and enable
  localparam LOOP_ENABLE = 8;
  localparam FREEZE_W = 4;
  localparam BIAS_W = CRB_FE_OFFSET_W + 1;  // offset plus estimate
  localparam LANE_PROD_W = CRB_ADC_W + CRB_FE_GAIN_W + 1;
  localparam BIAS_PROD_W = BIAS_W + CRB_FE_GAIN_W + 1;
  localparam SUM_W = BIAS_PROD_W + 1;
  localparam ROUND_SHIFT = 8;
  localparam SCALED_W = SUM_W - ROUND_SHIFT;
  localparam CODE_SHIFT = 2;  // ADC codes to quarter codes
  localparam BEAT_SUM_W = CRB_ADC_W + 3;
  localparam ABS_SUM_W = CRB_FE_W + 3;
  localparam ENV_SHIFT = 3;
  localparam ENV_USED_W = ABS_SUM_W - ENV_SHIFT;

  localparam [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam [CRB_FE_W-1:0] FE_MAX = {1'b0, {(CRB_FE_W - 1) {1'b1}}};
  localparam [CRB_FE_W-1:0] FE_MIN = {1'b1, {(CRB_FE_W - 1) {1'b0}}};
  localparam [CRB_ADC_W-1:0] ADC_MIN_CODE = CRB_ADC_MIN[CRB_ADC_W-1:0];
  localparam [CRB_ADC_W-1:0] ADC_MAX_CODE = CRB_ADC_MAX[CRB_ADC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] frc_adc_data;
  input wire [CRB_ADC_BUS_W-1:0] frc_rpl_data;
  input wire [CRB_SB_W-1:0] frc_sb;
  input wire [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  input wire [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  input wire [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  input wire [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  // The gain and baseline loops are not built, so their step shifts, the
  // freeze and compensation controls and the detector feedback are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [LOOP_CTRL_W-1:0] regs_fe_agc;
  input wire [LOOP_CTRL_W-1:0] regs_alt_fe_agc;
  input wire [LOOP_CTRL_W-1:0] regs_fe_blw;
  input wire [LOOP_CTRL_W-1:0] regs_alt_fe_blw;
  input wire [FREEZE_W-1:0] frc_freeze;
  input wire frc_ta_mode;
  input wire [CRB_ERR_BUS_W-1:0] fdts_err;
  input wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  input wire [CRB_SB_W-1:0] fdts_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [CRB_FE_BUS_W-1:0] sfe_data;
  output reg [CRB_SB_W-1:0] sfe_sb;
  output reg [CRB_LANES-1:0] sfe_fullscale;
  output reg [CRB_FE_ENV_W-1:0] sfe_envelope;
  output reg [CRB_FE_BASE_W-1:0] sfe_baseline;
  output wire [CRB_FE_GAIN_W-1:0] sfe_gain;
  output wire [CRB_FE_OFFSET_W-1:0] sfe_blw;

  genvar lane;

  // BEAT SETTINGS
  wire sfe_replay = frc_sb[CRB_SB_REPLAY];
  wire sfe_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS];
  wire [CRB_ADC_BUS_W-1:0] sfe_raw = sfe_replay ? frc_rpl_data : frc_adc_data;
  wire [CRB_FE_GAIN_W-1:0] sfe_prog_gain = sfe_replay ? regs_alt_fe_gain : regs_fe_gain;
  wire [CRB_FE_OFFSET_W-1:0] sfe_offset = sfe_replay ? regs_alt_fe_offset : regs_fe_offset;
  wire sfe_agc_en = sfe_replay ? regs_alt_fe_agc[LOOP_ENABLE] : regs_fe_agc[LOOP_ENABLE];
  wire sfe_blw_en = sfe_replay ? regs_alt_fe_blw[LOOP_ENABLE] : regs_fe_blw[LOOP_ENABLE];

  // LIVE GAIN AND BASELINE ESTIMATE
  // Both restart from their programmed state on a sector start and follow
  // the programmed values while their loop is disabled.
  reg [CRB_FE_GAIN_W-1:0] sfe_gain_q;
  reg [CRB_FE_OFFSET_W-1:0] sfe_blw_q;
  wire [CRB_FE_GAIN_W-1:0] sfe_beat_gain = (sfe_agc_en && !sfe_sos) ? sfe_gain_q : sfe_prog_gain;
  wire [CRB_FE_OFFSET_W-1:0] sfe_beat_blw = (sfe_blw_en && !sfe_sos) ? sfe_blw_q : {CRB_FE_OFFSET_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_gain_q <= CRB_DEF_FE_GAIN;
      sfe_blw_q  <= {CRB_FE_OFFSET_W{1'b0}};
    end else begin
      sfe_gain_q <= sfe_beat_gain;
      sfe_blw_q  <= sfe_beat_blw;
    end
  end

  assign sfe_gain = sfe_gain_q;
  assign sfe_blw  = sfe_blw_q;

  // BIAS PRODUCT
  // The bias is multiplied once per beat and subtracted after the lane
  // multiplies, so those stay 6 x 10 bits.
  wire [BIAS_W-1:0] sfe_bias = {sfe_offset[CRB_FE_OFFSET_W-1], sfe_offset} +
                               {sfe_beat_blw[CRB_FE_OFFSET_W-1], sfe_beat_blw};
  wire [BIAS_PROD_W-1:0] sfe_bias_ext = {{(BIAS_PROD_W - BIAS_W) {sfe_bias[BIAS_W-1]}}, sfe_bias};
  wire [BIAS_PROD_W-1:0] sfe_bias_gain = {{(BIAS_PROD_W - CRB_FE_GAIN_W) {1'b0}}, sfe_beat_gain};
  reg [BIAS_PROD_W-1:0] sfe_bias_prod_s1;

  always @(posedge clk) begin
    sfe_bias_prod_s1 <= $unsigned($signed(sfe_bias_ext) * $signed(sfe_bias_gain));
  end

  // SIDEBAND
  reg [CRB_SB_W-1:0] sfe_sb_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_sb_s1 <= {CRB_SB_W{1'b0}};
      sfe_sb    <= {CRB_SB_W{1'b0}};
    end else begin
      sfe_sb_s1 <= frc_sb;
      sfe_sb    <= sfe_sb_s1;
    end
  end

  // LANE MULTIPLIES AND FULL-SCALE FLAGS
  reg [CRB_LANES*LANE_PROD_W-1:0] sfe_lane_prod_s1;
  reg [CRB_LANES-1:0] sfe_fullscale_s1;
  wire [LANE_PROD_W-1:0] sfe_lane_gain = {{(LANE_PROD_W - CRB_FE_GAIN_W) {1'b0}}, sfe_beat_gain};

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_mul
      wire [CRB_ADC_W-1:0] sfe_code = sfe_raw[lane*CRB_ADC_W+:CRB_ADC_W];
      wire [LANE_PROD_W-1:0] sfe_code_ext = {
        {(LANE_PROD_W - CRB_ADC_W) {sfe_code[CRB_ADC_W-1]}}, sfe_code
      };

      always @(posedge clk) begin
        sfe_lane_prod_s1[lane*LANE_PROD_W+:LANE_PROD_W] <= $unsigned(
            $signed(sfe_code_ext) * $signed(sfe_lane_gain)
        );
        sfe_fullscale_s1[lane] <= (sfe_code == ADC_MIN_CODE) || (sfe_code == ADC_MAX_CODE);
      end
    end
  endgenerate

  // BASELINE MEASURE
  reg [BEAT_SUM_W-1:0] sfe_beat_sum_s1;
  reg [BEAT_SUM_W-1:0] sfe_beat_sum_s2;
  reg [BEAT_SUM_W-1:0] sfe_beat_sum;
  reg [CRB_ADC_W-1:0] sfe_sum_code;
  integer code_index;

  always @(*) begin
    sfe_beat_sum = {BEAT_SUM_W{1'b0}};
    for (code_index = 0; code_index < CRB_LANES; code_index = code_index + 1) begin
      sfe_sum_code = sfe_raw[code_index*CRB_ADC_W+:CRB_ADC_W];
      sfe_beat_sum = sfe_beat_sum + {{(BEAT_SUM_W - CRB_ADC_W) {sfe_sum_code[CRB_ADC_W-1]}}, sfe_sum_code};
    end
  end

  always @(posedge clk) begin
    sfe_beat_sum_s1 <= sfe_beat_sum;
    sfe_beat_sum_s2 <= sfe_beat_sum_s1;
  end

  // ROUND AND SATURATE
  wire [CRB_FE_BUS_W-1:0] sfe_x;
  wire [CRB_LANES*CRB_FE_W-1:0] sfe_abs_x;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_out
      wire [LANE_PROD_W-1:0] sfe_prod = sfe_lane_prod_s1[lane*LANE_PROD_W+:LANE_PROD_W];
      // The fraction bits only carry into the rounded value.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] sfe_sum = {
        {(SUM_W - LANE_PROD_W - CODE_SHIFT) {sfe_prod[LANE_PROD_W-1]}}, sfe_prod, {CODE_SHIFT{1'b0}}
      } - {{(SUM_W - BIAS_PROD_W) {sfe_bias_prod_s1[BIAS_PROD_W-1]}}, sfe_bias_prod_s1} + ROUND_HALF;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SCALED_W-1:0] sfe_scaled = sfe_sum[SUM_W-1:ROUND_SHIFT];
      wire sfe_negative = sfe_scaled[SCALED_W-1];
      wire sfe_in_range = (sfe_scaled[SCALED_W-1:CRB_FE_W-1] == {(SCALED_W - CRB_FE_W + 1) {1'b0}}) ||
                          (sfe_scaled[SCALED_W-1:CRB_FE_W-1] == {(SCALED_W - CRB_FE_W + 1) {1'b1}});
      wire [CRB_FE_W-1:0] sfe_clipped = sfe_in_range ? sfe_scaled[CRB_FE_W-1:0] :
                                        sfe_negative ? FE_MIN : FE_MAX;
      wire [CRB_FE_W-1:0] sfe_lane_x = sfe_sb_s1[CRB_SB_VALID] ? sfe_clipped : {CRB_FE_W{1'b0}};

      assign sfe_x[lane*CRB_FE_W+:CRB_FE_W] = sfe_lane_x;
      assign sfe_abs_x[lane*CRB_FE_W+:CRB_FE_W] = sfe_lane_x[CRB_FE_W-1] ? -sfe_lane_x : sfe_lane_x;
    end
  endgenerate

  // ENVELOPE MEASURE
  // The magnitude of -128 wraps to 8'h80, which still reads as 128 unsigned.
  reg [ABS_SUM_W-1:0] sfe_abs_sum;
  integer abs_index;

  always @(*) begin
    sfe_abs_sum = {ABS_SUM_W{1'b0}};
    for (abs_index = 0; abs_index < CRB_LANES; abs_index = abs_index + 1) begin
      sfe_abs_sum = sfe_abs_sum + {{(ABS_SUM_W - CRB_FE_W) {1'b0}}, sfe_abs_x[abs_index*CRB_FE_W+:CRB_FE_W]};
    end
  end

  // OUTPUT STAGE
  // Data resets to zero, so the stream is zero outside sectors from reset on.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_data <= {CRB_FE_BUS_W{1'b0}};
    end else begin
      sfe_data <= sfe_x;
    end
  end

  always @(posedge clk) begin
    sfe_fullscale <= sfe_fullscale_s1;
    sfe_envelope <= {{(CRB_FE_ENV_W - ENV_USED_W) {1'b0}}, sfe_abs_sum[ABS_SUM_W-1:ENV_SHIFT]};
    sfe_baseline  <= {{(CRB_FE_BASE_W - BEAT_SUM_W) {sfe_beat_sum_s1[BEAT_SUM_W-1]}}, sfe_beat_sum_s1} +
                     {{(CRB_FE_BASE_W - BEAT_SUM_W) {sfe_beat_sum_s2[BEAT_SUM_W-1]}}, sfe_beat_sum_s2};
  end

endmodule
