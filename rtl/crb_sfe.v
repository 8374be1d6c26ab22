// Sample front end with input select, offset and baseline removal, digital gain, its loops and beat measures.
module crb_sfe (
    clk,
    rst_n,
    frc_adc_data,
    frc_rpl_data,
    frc_rpl_fullscale,
    frc_sb,
    regs_fe_gain,
    regs_fe_offset,
    regs_alt_fe_gain,
    regs_alt_fe_offset,
    regs_fe_agc,
    regs_alt_fe_agc,
    regs_fe_blw,
    regs_alt_fe_blw,
    regs_adapt_start,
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

  localparam BIAS_W = CRB_FE_OFFSET_W + 1;  // offset plus estimate
  localparam LANE_PROD_W = CRB_RPL_W + CRB_FE_GAIN_W + 1;
  localparam BIAS_PROD_W = BIAS_W + CRB_FE_GAIN_W + 1;
  localparam SUM_W = BIAS_PROD_W + 1;
  localparam ROUND_SHIFT = 8;
  localparam SCALED_W = SUM_W - ROUND_SHIFT;
  localparam BEAT_SUM_W = CRB_RPL_W + 3;
  localparam PAIR_SUM_W = BEAT_SUM_W + 1;
  localparam MEAN_SHIFT = 4;  // two beats of quarter codes to one quarter code
  localparam MEAN_W = PAIR_SUM_W - MEAN_SHIFT;
  localparam ABS_SUM_W = CRB_FE_W + 3;
  localparam ENV_SHIFT = 3;
  localparam ENV_USED_W = ABS_SUM_W - ENV_SHIFT;
  localparam GAIN_ACC_W = CRB_FE_GAIN_W + CRB_FE_LOOP_FRAC;
  localparam BLW_ACC_W = CRB_FE_BLW_W + CRB_FE_LOOP_FRAC;
  localparam ERR_PROD_W = CRB_ERR_W + CRB_EQ_W;
  localparam ERR_PROD_SUM_W = ERR_PROD_W + 3;
  localparam ERR_SUM_W = CRB_ERR_W + 3;
  localparam GAIN_STEP_W = ERR_PROD_SUM_W + CRB_FE_AGC_SCALE;
  localparam BLW_STEP_W = ERR_SUM_W + CRB_FE_LOOP_FRAC;
  localparam FREEZE_DELAY = CRB_LMS_ERR_DELAY - 1;  // freeze to the error of its beat
  localparam LOOP_FREEZE_W = 2;
  localparam LOOP_FREEZE_GAIN = 0;
  localparam LOOP_FREEZE_BASELINE = 1;
  localparam ERR_BEAT_W = CRB_TR_SWITCH_W - 2;  // saturates past the last start symbol
  localparam SYMBOL_SHIFT = 3;
  localparam PENDING_W = 2;  // starts at least 8 clocks apart, 12 clocks to the error

  localparam [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam [PAIR_SUM_W-1:0] MEAN_HALF = 1 << (MEAN_SHIFT - 1);
  localparam [CRB_FE_W-1:0] FE_MAX = {1'b0, {(CRB_FE_W - 1) {1'b1}}};
  localparam [CRB_FE_W-1:0] FE_MIN = {1'b1, {(CRB_FE_W - 1) {1'b0}}};
  localparam [CRB_ADC_W-1:0] ADC_MIN_CODE = CRB_ADC_MIN[CRB_ADC_W-1:0];
  localparam [CRB_ADC_W-1:0] ADC_MAX_CODE = CRB_ADC_MAX[CRB_ADC_W-1:0];
  localparam [CRB_FE_BLW_W-1:0] BLW_MAX = {1'b0, {(CRB_FE_BLW_W - 1) {1'b1}}};
  localparam [CRB_FE_BLW_W-1:0] BLW_MIN = {1'b1, {(CRB_FE_BLW_W - 1) {1'b0}}};
  localparam [GAIN_ACC_W-1:0] GAIN_ACC_MAX = {GAIN_ACC_W{1'b1}};
  localparam [BLW_ACC_W-1:0] BLW_ACC_MAX = {1'b0, {(BLW_ACC_W - 1) {1'b1}}};
  localparam [BLW_ACC_W-1:0] BLW_ACC_MIN = {1'b1, {(BLW_ACC_W - 1) {1'b0}}};
  localparam [PENDING_W-1:0] PENDING_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] frc_adc_data;
  input wire [CRB_RPL_BUS_W-1:0] frc_rpl_data;
  input wire [CRB_LANES-1:0] frc_rpl_fullscale;
  input wire [CRB_SB_W-1:0] frc_sb;
  input wire [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  input wire [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  input wire [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  input wire [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  // Bits 7:5 of the loop registers are reserved.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  input wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  input wire [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  input wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  input wire [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  // Only the gain and baseline freezes act here.
  input wire [CRB_FREEZE_W-1:0] frc_freeze;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire frc_ta_mode;
  input wire [CRB_ERR_BUS_W-1:0] fdts_err;
  input wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  // The tag and the fault and late flags of the error beat are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_SB_W-1:0] fdts_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [CRB_FE_BUS_W-1:0] sfe_data;
  output reg [CRB_SB_W-1:0] sfe_sb;
  output reg [CRB_LANES-1:0] sfe_fullscale;
  output reg [CRB_FE_ENV_W-1:0] sfe_envelope;
  output reg [CRB_FE_BASE_W-1:0] sfe_baseline;
  output wire [CRB_FE_GAIN_W-1:0] sfe_gain;
  output wire [CRB_FE_BLW_W-1:0] sfe_blw;

  genvar lane;

  // BEAT SETTINGS
  wire sfe_replay = frc_sb[CRB_SB_REPLAY];
  wire sfe_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS];
  wire [CRB_FE_GAIN_W-1:0] sfe_prog_gain = sfe_replay ? regs_alt_fe_gain : regs_fe_gain;
  wire [CRB_FE_OFFSET_W-1:0] sfe_offset = sfe_replay ? regs_alt_fe_offset : regs_fe_offset;
  wire sfe_agc_en = sfe_replay ? regs_alt_fe_agc[CRB_FE_LOOP_EN] : regs_fe_agc[CRB_FE_LOOP_EN];
  wire sfe_blw_en = sfe_replay ? regs_alt_fe_blw[CRB_FE_LOOP_EN] : regs_fe_blw[CRB_FE_LOOP_EN];

  // QUARTER-CODE SAMPLES
  // Live codes carry no fraction, so a held replay of a sector repeats it exactly.
  wire [CRB_RPL_BUS_W-1:0] sfe_live;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_live
      assign sfe_live[lane*CRB_RPL_W+:CRB_RPL_W] = {
        frc_adc_data[lane*CRB_ADC_W+:CRB_ADC_W], {CRB_RPL_FRAC{1'b0}}
      };
    end
  endgenerate

  wire [CRB_RPL_BUS_W-1:0] sfe_raw = sfe_replay ? frc_rpl_data : sfe_live;

  // BASELINE MEASURE
  // Beat sums stay in quarter codes. The measure and the fast estimate round
  // only after adding two beats.
  reg [BEAT_SUM_W-1:0] sfe_beat_sum_s1;
  reg [BEAT_SUM_W-1:0] sfe_beat_sum_s2;
  reg [BEAT_SUM_W-1:0] sfe_beat_sum;
  reg [CRB_RPL_W-1:0] sfe_sum_code;
  integer code_index;

  always @(*) begin
    sfe_beat_sum = {BEAT_SUM_W{1'b0}};
    for (code_index = 0; code_index < CRB_LANES; code_index = code_index + 1) begin
      sfe_sum_code = sfe_raw[code_index*CRB_RPL_W+:CRB_RPL_W];
      sfe_beat_sum = sfe_beat_sum + {{(BEAT_SUM_W - CRB_RPL_W) {sfe_sum_code[CRB_RPL_W-1]}}, sfe_sum_code};
    end
  end

  always @(posedge clk) begin
    sfe_beat_sum_s1 <= sfe_beat_sum;
    sfe_beat_sum_s2 <= sfe_beat_sum_s1;
  end

  // FAST BASELINE ESTIMATE
  // Mean of the two beats before the current one, used in thermal-asperity mode.
  reg [MEAN_W-1:0] sfe_mean_q;
  // The fraction bits only carry into the rounded mean.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_SUM_W-1:0] sfe_pair_sum = {sfe_beat_sum[BEAT_SUM_W-1], sfe_beat_sum} +
                                        {sfe_beat_sum_s1[BEAT_SUM_W-1], sfe_beat_sum_s1} + MEAN_HALF;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_mean_q <= {MEAN_W{1'b0}};
    end else begin
      sfe_mean_q <= sfe_pair_sum[PAIR_SUM_W-1:MEAN_SHIFT];
    end
  end

  wire [BIAS_W-1:0] sfe_ta_diff = {{(BIAS_W - MEAN_W) {sfe_mean_q[MEAN_W-1]}}, sfe_mean_q} -
                                  {sfe_offset[CRB_FE_OFFSET_W-1], sfe_offset};
  wire sfe_ta_in_range = (sfe_ta_diff[BIAS_W-1] == sfe_ta_diff[BIAS_W-2]);
  wire [CRB_FE_BLW_W-1:0] sfe_ta_blw = sfe_ta_in_range ? sfe_ta_diff[CRB_FE_BLW_W-1:0] :
                                       sfe_ta_diff[BIAS_W-1] ? BLW_MIN : BLW_MAX;

  // LOOP STATE
  // Both loops restart from their programmed state on a sector start. A
  // disabled loop uses the programmed value for every beat.
  reg [GAIN_ACC_W-1:0] sfe_gain_acc_q;
  reg [BLW_ACC_W-1:0] sfe_blw_acc_q;
  wire [CRB_FE_GAIN_W-1:0] sfe_loop_gain = sfe_gain_acc_q[GAIN_ACC_W-1:CRB_FE_LOOP_FRAC];
  wire [CRB_FE_BLW_W-1:0] sfe_loop_blw = sfe_blw_acc_q[BLW_ACC_W-1:CRB_FE_LOOP_FRAC];
  wire [CRB_FE_GAIN_W-1:0] sfe_beat_gain = (sfe_agc_en && !sfe_sos) ? sfe_loop_gain : sfe_prog_gain;
  wire [CRB_FE_BLW_W-1:0] sfe_beat_blw = sfe_sos ? {CRB_FE_BLW_W{1'b0}} :
                                         frc_ta_mode ? sfe_ta_blw :
                                         sfe_blw_en ? sfe_loop_blw : {CRB_FE_BLW_W{1'b0}};

  // ERROR BEAT SELECTION
  // Errors count only for the sector that entered last. A sector shorter
  // than the pipeline has its first error beat arrive after the next sector
  // has entered, so the starts still on their way to the error stage are
  // counted, and a first error beat takes the loops only when its own start
  // is the last one left.
  reg [PENDING_W-1:0] sfe_err_pending_q;  // starts not yet at the error stage
  reg sfe_err_own_q;
  wire sfe_err_sos = fdts_sb[CRB_SB_VALID] & fdts_sb[CRB_SB_SOS];
  wire sfe_err_latest = (sfe_err_pending_q == PENDING_ONE);
  wire sfe_err_own = !sfe_sos && (sfe_err_sos ? sfe_err_latest : sfe_err_own_q);
  wire sfe_err_use = sfe_err_own && fdts_sb[CRB_SB_VALID];
  wire sfe_err_replay = fdts_sb[CRB_SB_REPLAY];
  wire [CRB_FE_LOOP_W-1:0] sfe_err_agc = sfe_err_replay ? regs_alt_fe_agc : regs_fe_agc;
  wire [CRB_FE_LOOP_W-1:0] sfe_err_blw = sfe_err_replay ? regs_alt_fe_blw : regs_fe_blw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_err_pending_q <= {PENDING_W{1'b0}};
      sfe_err_own_q <= 1'b0;
    end else begin
      sfe_err_pending_q <= sfe_err_pending_q + {{(PENDING_W - 1) {1'b0}}, sfe_sos} -
                           {{(PENDING_W - 1) {1'b0}}, sfe_err_sos};
      sfe_err_own_q <= sfe_err_own;
    end
  end

  // ADAPTATION START
  // Error beats are counted from the sector's first one, and a beat adapts
  // once its first symbol has reached ADAPT_START.
  reg [ERR_BEAT_W-1:0] sfe_err_next_q;
  wire [ERR_BEAT_W-1:0] sfe_err_beat = sfe_err_sos ? {ERR_BEAT_W{1'b0}} : sfe_err_next_q;
  wire [ERR_BEAT_W+SYMBOL_SHIFT-1:0] sfe_err_symbol = {sfe_err_beat, {SYMBOL_SHIFT{1'b0}}};
  wire sfe_err_started = sfe_err_symbol >= {{(ERR_BEAT_W + SYMBOL_SHIFT - CRB_TR_SWITCH_W) {1'b0}},
                                            regs_adapt_start};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_err_next_q <= {ERR_BEAT_W{1'b0}};
    end else if (fdts_sb[CRB_SB_VALID] && !(&sfe_err_beat)) begin
      sfe_err_next_q <= sfe_err_beat + 1'b1;
    end
  end

  // FREEZE OF THE ERROR BEAT
  // The freeze of a beat arrives one clock after it leaves the front end and
  // is delayed here to meet that beat's error.
  reg [FREEZE_DELAY*LOOP_FREEZE_W-1:0] sfe_freeze_line_q;
  wire [LOOP_FREEZE_W-1:0] sfe_freeze_in = {
    frc_freeze[CRB_FREEZE_BASELINE], frc_freeze[CRB_FREEZE_GAIN]
  };
  wire [LOOP_FREEZE_W-1:0] sfe_err_freeze = sfe_freeze_line_q[(FREEZE_DELAY-1)*LOOP_FREEZE_W+:LOOP_FREEZE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_freeze_line_q <= {(FREEZE_DELAY * LOOP_FREEZE_W) {1'b0}};
    end else begin
      sfe_freeze_line_q <= {sfe_freeze_line_q[(FREEZE_DELAY-1)*LOOP_FREEZE_W-1:0], sfe_freeze_in};
    end
  end

  wire sfe_err_adapt = sfe_err_use && sfe_err_started;

  // ERROR PRODUCTS
  reg [CRB_LANES*ERR_PROD_W-1:0] sfe_err_prod_s1;
  reg [ERR_SUM_W-1:0] sfe_err_sum_s1;
  reg [ERR_SUM_W-1:0] sfe_err_sum;
  reg [CRB_ERR_W-1:0] sfe_sum_err;
  integer err_index;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_err
      wire [ CRB_ERR_W-1:0] sfe_e = fdts_err[lane*CRB_ERR_W+:CRB_ERR_W];
      wire [  CRB_EQ_W-1:0] sfe_i = fdts_ideal[lane*CRB_EQ_W+:CRB_EQ_W];
      wire [ERR_PROD_W-1:0] sfe_e_ext = {{(ERR_PROD_W - CRB_ERR_W) {sfe_e[CRB_ERR_W-1]}}, sfe_e};
      wire [ERR_PROD_W-1:0] sfe_i_ext = {{(ERR_PROD_W - CRB_EQ_W) {sfe_i[CRB_EQ_W-1]}}, sfe_i};

      always @(posedge clk) begin
        sfe_err_prod_s1[lane*ERR_PROD_W+:ERR_PROD_W] <=
            $unsigned($signed(sfe_e_ext) * $signed(sfe_i_ext));
      end
    end
  endgenerate

  always @(*) begin
    sfe_err_sum = {ERR_SUM_W{1'b0}};
    for (err_index = 0; err_index < CRB_LANES; err_index = err_index + 1) begin
      sfe_sum_err = fdts_err[err_index*CRB_ERR_W+:CRB_ERR_W];
      sfe_err_sum = sfe_err_sum + {{(ERR_SUM_W - CRB_ERR_W) {sfe_sum_err[CRB_ERR_W-1]}}, sfe_sum_err};
    end
  end

  always @(posedge clk) begin
    sfe_err_sum_s1 <= sfe_err_sum;
  end

  // BEAT TERMS
  reg [ERR_PROD_SUM_W-1:0] sfe_prod_sum;
  reg [ERR_PROD_W-1:0] sfe_sum_prod;
  reg [ERR_PROD_SUM_W-1:0] sfe_prod_sum_s2;
  reg [ERR_SUM_W-1:0] sfe_err_sum_s2;
  integer prod_index;

  always @(*) begin
    sfe_prod_sum = {ERR_PROD_SUM_W{1'b0}};
    for (prod_index = 0; prod_index < CRB_LANES; prod_index = prod_index + 1) begin
      sfe_sum_prod = sfe_err_prod_s1[prod_index*ERR_PROD_W+:ERR_PROD_W];
      sfe_prod_sum = sfe_prod_sum +
                     {{(ERR_PROD_SUM_W - ERR_PROD_W) {sfe_sum_prod[ERR_PROD_W-1]}}, sfe_sum_prod};
    end
  end

  always @(posedge clk) begin
    sfe_prod_sum_s2 <= sfe_prod_sum;
    sfe_err_sum_s2  <= sfe_err_sum_s1;
  end

  // UPDATE CONTROL
  // A sector start drops the updates still in flight.
  reg sfe_agc_upd_s1;
  reg sfe_agc_upd_s2;
  reg sfe_blw_upd_s1;
  reg sfe_blw_upd_s2;
  reg [CRB_FE_STEP_W-1:0] sfe_agc_step_s1;
  reg [CRB_FE_STEP_W-1:0] sfe_agc_step_s2;
  reg [CRB_FE_STEP_W-1:0] sfe_blw_step_s1;
  reg [CRB_FE_STEP_W-1:0] sfe_blw_step_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_agc_upd_s1 <= 1'b0;
      sfe_agc_upd_s2 <= 1'b0;
      sfe_blw_upd_s1 <= 1'b0;
      sfe_blw_upd_s2 <= 1'b0;
    end else begin
      sfe_agc_upd_s1 <= sfe_err_adapt && sfe_err_agc[CRB_FE_LOOP_EN] && !sfe_err_freeze[LOOP_FREEZE_GAIN];
      sfe_agc_upd_s2 <= sfe_agc_upd_s1 && !sfe_sos;
      sfe_blw_upd_s1 <= sfe_err_adapt && sfe_err_blw[CRB_FE_LOOP_EN] && !sfe_err_freeze[LOOP_FREEZE_BASELINE];
      sfe_blw_upd_s2 <= sfe_blw_upd_s1 && !sfe_sos;
    end
  end

  always @(posedge clk) begin
    sfe_agc_step_s1 <= sfe_err_agc[CRB_FE_STEP_W-1:0];
    sfe_agc_step_s2 <= sfe_agc_step_s1;
    sfe_blw_step_s1 <= sfe_err_blw[CRB_FE_STEP_W-1:0];
    sfe_blw_step_s2 <= sfe_blw_step_s1;
  end

  // GAIN LOOP
  wire [GAIN_STEP_W-1:0] sfe_gain_scaled = {sfe_prod_sum_s2, {CRB_FE_AGC_SCALE{1'b0}}};
  wire [GAIN_STEP_W-1:0] sfe_gain_step = $unsigned($signed(sfe_gain_scaled) >>> sfe_agc_step_s2);
  wire [GAIN_STEP_W:0] sfe_gain_next = {{(GAIN_STEP_W + 1 - GAIN_ACC_W) {1'b0}}, sfe_gain_acc_q} -
                                       {sfe_gain_step[GAIN_STEP_W-1], sfe_gain_step};
  wire sfe_gain_low = sfe_gain_next[GAIN_STEP_W];
  wire sfe_gain_high = |sfe_gain_next[GAIN_STEP_W-1:GAIN_ACC_W];
  wire [GAIN_ACC_W-1:0] sfe_gain_sat = sfe_gain_low ? {GAIN_ACC_W{1'b0}} :
                                       sfe_gain_high ? GAIN_ACC_MAX : sfe_gain_next[GAIN_ACC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_gain_acc_q <= {CRB_DEF_FE_GAIN, {CRB_FE_LOOP_FRAC{1'b0}}};
    end else if (sfe_sos) begin
      sfe_gain_acc_q <= {sfe_prog_gain, {CRB_FE_LOOP_FRAC{1'b0}}};
    end else if (sfe_agc_upd_s2) begin
      sfe_gain_acc_q <= sfe_gain_sat;
    end
  end

  // BASELINE LOOP
  // Thermal-asperity mode overrides the loop and the freeze, and the loop
  // goes on from the last fast estimate when the mode ends.
  wire [BLW_STEP_W-1:0] sfe_blw_scaled = {sfe_err_sum_s2, {CRB_FE_LOOP_FRAC{1'b0}}};
  wire [BLW_STEP_W-1:0] sfe_blw_step = $unsigned($signed(sfe_blw_scaled) >>> sfe_blw_step_s2);
  wire [BLW_STEP_W:0] sfe_blw_next = {
    {(BLW_STEP_W + 1 - BLW_ACC_W) {sfe_blw_acc_q[BLW_ACC_W-1]}}, sfe_blw_acc_q
  } + {sfe_blw_step[BLW_STEP_W-1], sfe_blw_step};
  wire sfe_blw_in_range = (sfe_blw_next[BLW_STEP_W:BLW_ACC_W-1] == {(BLW_STEP_W - BLW_ACC_W + 2) {1'b0}}) ||
                          (sfe_blw_next[BLW_STEP_W:BLW_ACC_W-1] == {(BLW_STEP_W - BLW_ACC_W + 2) {1'b1}});
  wire [BLW_ACC_W-1:0] sfe_blw_sat = sfe_blw_in_range ? sfe_blw_next[BLW_ACC_W-1:0] :
                                     sfe_blw_next[BLW_STEP_W] ? BLW_ACC_MIN : BLW_ACC_MAX;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_blw_acc_q <= {BLW_ACC_W{1'b0}};
    end else if (sfe_sos) begin
      sfe_blw_acc_q <= {BLW_ACC_W{1'b0}};
    end else if (frc_ta_mode) begin
      sfe_blw_acc_q <= {sfe_ta_blw, {CRB_FE_LOOP_FRAC{1'b0}}};
    end else if (sfe_blw_upd_s2) begin
      sfe_blw_acc_q <= sfe_blw_sat;
    end
  end

  // READBACK
  // The gain and estimate applied to the last beat, in or out of a sector.
  reg [CRB_FE_GAIN_W-1:0] sfe_gain_q;
  reg [ CRB_FE_BLW_W-1:0] sfe_blw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_gain_q <= CRB_DEF_FE_GAIN;
      sfe_blw_q  <= {CRB_FE_BLW_W{1'b0}};
    end else begin
      sfe_gain_q <= sfe_beat_gain;
      sfe_blw_q  <= sfe_beat_blw;
    end
  end

  assign sfe_gain = sfe_gain_q;
  assign sfe_blw  = sfe_blw_q;

  // BIAS PRODUCT
  // The bias is multiplied once per beat and subtracted after the lane
  // multiplies, so those stay 8 x 10 bits.
  wire [BIAS_W-1:0] sfe_bias = {sfe_offset[CRB_FE_OFFSET_W-1], sfe_offset} +
                               {sfe_beat_blw[CRB_FE_BLW_W-1], sfe_beat_blw};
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
      wire [CRB_RPL_W-1:0] sfe_code = sfe_raw[lane*CRB_RPL_W+:CRB_RPL_W];
      wire [CRB_ADC_W-1:0] sfe_adc_code = frc_adc_data[lane*CRB_ADC_W+:CRB_ADC_W];
      wire [LANE_PROD_W-1:0] sfe_code_ext = {
        {(LANE_PROD_W - CRB_RPL_W) {sfe_code[CRB_RPL_W-1]}}, sfe_code
      };
      wire sfe_live_fullscale = (sfe_adc_code == ADC_MIN_CODE) || (sfe_adc_code == ADC_MAX_CODE);

      always @(posedge clk) begin
        sfe_lane_prod_s1[lane*LANE_PROD_W+:LANE_PROD_W] <= $unsigned(
            $signed(sfe_code_ext) * $signed(sfe_lane_gain)
        );
        sfe_fullscale_s1[lane] <= sfe_replay ? frc_rpl_fullscale[lane] : sfe_live_fullscale;
      end
    end
  endgenerate

  // ROUND AND SATURATE
  wire [CRB_FE_BUS_W-1:0] sfe_x;
  wire [CRB_LANES*CRB_FE_W-1:0] sfe_abs_x;

  generate
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin : g_out
      wire [LANE_PROD_W-1:0] sfe_prod = sfe_lane_prod_s1[lane*LANE_PROD_W+:LANE_PROD_W];
      // The fraction bits only carry into the rounded value.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SUM_W-1:0] sfe_sum = {{(SUM_W - LANE_PROD_W) {sfe_prod[LANE_PROD_W-1]}}, sfe_prod} -
                                 {{(SUM_W - BIAS_PROD_W) {sfe_bias_prod_s1[BIAS_PROD_W-1]}}, sfe_bias_prod_s1} +
                                 ROUND_HALF;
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
  // The measure drops the fraction of replayed samples.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAIR_SUM_W-1:0] sfe_measure_sum = {sfe_beat_sum_s1[BEAT_SUM_W-1], sfe_beat_sum_s1} +
                                          {sfe_beat_sum_s2[BEAT_SUM_W-1], sfe_beat_sum_s2};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfe_data <= {CRB_FE_BUS_W{1'b0}};
    end else begin
      sfe_data <= sfe_x;
    end
  end

  always @(posedge clk) begin
    sfe_fullscale <= sfe_fullscale_s1;
    sfe_envelope  <= {{(CRB_FE_ENV_W - ENV_USED_W) {1'b0}}, sfe_abs_sum[ABS_SUM_W-1:ENV_SHIFT]};
    sfe_baseline  <= sfe_measure_sum[PAIR_SUM_W-1:CRB_RPL_FRAC];
  end

endmodule
