// Shadow and active copies of the scalar datapath settings.
module crb_regs_set (
    clk,
    rst_n,
    regs_dec_addr,
    regs_addr,
    regs_wr_fire,
    regs_wr_word,
    regs_commit_apply,
    regs_set_hit,
    regs_set_rdata,
    regs_fe_gain,
    regs_fe_offset,
    regs_fe_agc,
    regs_fe_blw,
    regs_alt_fe_gain,
    regs_alt_fe_offset,
    regs_alt_fe_agc,
    regs_alt_fe_blw,
    regs_eq_coef,
    regs_eq_reload,
    regs_eq_target,
    regs_eq_lms,
    regs_alt_eq_lms,
    regs_eq_adapt_mask,
    regs_adapt_start,
    regs_alt_eq_adapt_mask,
    regs_tr_ctrl,
    regs_tr_phase,
    regs_tr_freq,
    regs_tr_gain_acq,
    regs_tr_gain_trk,
    regs_tr_switch,
    regs_tr_zps_target,
    regs_tr_lock,
    regs_alt_tr_mode,
    regs_alt_tr_gain_acq,
    regs_alt_tr_gain_trk,
    regs_alt_span,
    regs_vit_mask,
    regs_vit_bm_shift,
    regs_sync_pattern,
    regs_sync_len,
    regs_sync_tol,
    regs_alt_sync_tol,
    regs_sync_win_start,
    regs_sync_win_len,
    regs_sector_bytes,
    regs_erase_guard,
    regs_alt_erase_guard,
    regs_flt_sat,
    regs_flt_ta,
    regs_alt_flt_ta,
    regs_flt_drop,
    regs_flt_lol,
    regs_flt_mask,
    regs_flt_holdoff,
    regs_flt_autolock,
    regs_flt_ta_comp,
    regs_alt_flt_ta_comp,
    regs_flt_span_merge,
    regs_capt_tail
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"
  `include "crb_fdts_defaults.vh"

  // FIELD WIDTHS AND MASKS
  localparam COEF_BUS_W = CRB_FIR_TAPS * CRB_FIR_COEF_W;
  localparam COEF_INDEX_W = $clog2(CRB_FIR_TAPS);
  localparam TARGET_BUS_W = CRB_TARGET_TAPS * CRB_TARGET_W;
  localparam SYNC_TOL_LSB = 8;
  localparam [CRB_FE_LOOP_W-1:0] LOOP_MASK = 9'h11F;
  localparam [CRB_TR_GAIN_REG_W-1:0] TR_GAIN_MASK = 13'h1F1F;
  localparam [CRB_FLT_REG_W-1:0] FLT_TA_MASK = 32'h03FF_03FF;
  localparam [CRB_FLT_REG_W-1:0] FLT_DROP_MASK = 32'h00FF_03FF;
  localparam [CRB_FLT_REG_W-1:0] FLT_MASK_MASK = 32'h1F1F_1F1F;
  localparam [CRB_ALT_SPAN_W-1:0] ALT_SPAN_MASK = 12'hFF1;
  localparam [COEF_BUS_W-1:0] EQ_COEF_DEF =
      {{(COEF_BUS_W - CRB_FIR_COEF_W) {1'b0}}, CRB_DEF_EQ_MAIN} << (CRB_DEF_EQ_MAIN_TAP * CRB_FIR_COEF_W);

  input wire clk;
  input wire rst_n;
  input wire [CRB_APB_ADDR_W-1:0] regs_dec_addr;
  input wire [CRB_APB_ADDR_W-1:0] regs_addr;
  input wire regs_wr_fire;
  input wire [CRB_APB_DATA_W-1:0] regs_wr_word;  // written bytes merged into the old value
  input wire regs_commit_apply;
  output reg regs_set_hit;
  output reg [CRB_APB_DATA_W-1:0] regs_set_rdata;
  output reg [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  output reg [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  output reg [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  output reg [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  output reg [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  output reg [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  output reg [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  output reg [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  output reg [COEF_BUS_W-1:0] regs_eq_coef;
  output reg regs_eq_reload;  // the commit just applied took a written table
  output reg [TARGET_BUS_W-1:0] regs_eq_target;
  output reg [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  output reg [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  output reg [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  output reg [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  output reg [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  output reg [CRB_TR_CTRL_W-1:0] regs_tr_ctrl;
  output reg [CRB_PHASE_W-1:0] regs_tr_phase;
  output reg [CRB_FREQ_W-1:0] regs_tr_freq;
  output reg [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_acq;
  output reg [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_trk;
  output reg [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  output reg [CRB_PHASE_W-1:0] regs_tr_zps_target;
  output reg [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  output reg [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  output reg [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq;
  output reg [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk;
  output reg [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  output reg [CRB_VIT_MASK_W-1:0] regs_vit_mask;
  output reg [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift;
  output reg [CRB_SYNC_PAT_W-1:0] regs_sync_pattern;
  output reg [CRB_SYNC_LEN_W-1:0] regs_sync_len;
  output reg [CRB_SYNC_TOL_W-1:0] regs_sync_tol;
  output reg [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol;
  output reg [CRB_SYNC_WIN_W-1:0] regs_sync_win_start;
  output reg [CRB_SYNC_WIN_W-1:0] regs_sync_win_len;
  output reg [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes;
  output reg [CRB_GUARD_W-1:0] regs_erase_guard;
  output reg [CRB_GUARD_W-1:0] regs_alt_erase_guard;
  output reg [CRB_FLT_SAT_W-1:0] regs_flt_sat;
  output reg [CRB_FLT_REG_W-1:0] regs_flt_ta;
  output reg [CRB_FLT_REG_W-1:0] regs_alt_flt_ta;
  output reg [CRB_FLT_REG_W-1:0] regs_flt_drop;
  output reg [CRB_FLT_REG_W-1:0] regs_flt_lol;
  output reg [CRB_FLT_REG_W-1:0] regs_flt_mask;
  output reg [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  output reg [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock;
  output reg regs_flt_ta_comp;
  output reg regs_alt_flt_ta_comp;
  output reg [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  output reg [CRB_CAPT_TAIL_W-1:0] regs_capt_tail;

  // SHADOW COPY
  reg [CRB_FE_GAIN_W-1:0] regs_fe_gain_shadow;
  reg [CRB_FE_OFFSET_W-1:0] regs_fe_offset_shadow;
  reg [CRB_FE_LOOP_W-1:0] regs_fe_agc_shadow;
  reg [CRB_FE_LOOP_W-1:0] regs_fe_blw_shadow;
  reg [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain_shadow;
  reg [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset_shadow;
  reg [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc_shadow;
  reg [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw_shadow;
  reg [COEF_BUS_W-1:0] regs_eq_coef_shadow;
  reg [TARGET_BUS_W-1:0] regs_eq_target_shadow;
  reg [CRB_EQ_LMS_W-1:0] regs_eq_lms_shadow;
  reg [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms_shadow;
  reg [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask_shadow;
  reg [CRB_TR_SWITCH_W-1:0] regs_adapt_start_shadow;
  reg [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask_shadow;
  reg [CRB_TR_CTRL_W-1:0] regs_tr_ctrl_shadow;
  reg [CRB_PHASE_W-1:0] regs_tr_phase_shadow;
  reg [CRB_FREQ_W-1:0] regs_tr_freq_shadow;
  reg [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_acq_shadow;
  reg [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_trk_shadow;
  reg [CRB_TR_SWITCH_W-1:0] regs_tr_switch_shadow;
  reg [CRB_PHASE_W-1:0] regs_tr_zps_target_shadow;
  reg [CRB_TR_LOCK_W-1:0] regs_tr_lock_shadow;
  reg [CRB_TR_MODE_W-1:0] regs_alt_tr_mode_shadow;
  reg [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq_shadow;
  reg [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk_shadow;
  reg [CRB_ALT_SPAN_W-1:0] regs_alt_span_shadow;
  reg [CRB_VIT_MASK_W-1:0] regs_vit_mask_shadow;
  reg [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift_shadow;
  reg [CRB_SYNC_PAT_W-1:0] regs_sync_pattern_shadow;
  reg [CRB_SYNC_LEN_W-1:0] regs_sync_len_shadow;
  reg [CRB_SYNC_TOL_W-1:0] regs_sync_tol_shadow;
  reg [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol_shadow;
  reg [CRB_SYNC_WIN_W-1:0] regs_sync_win_start_shadow;
  reg [CRB_SYNC_WIN_W-1:0] regs_sync_win_len_shadow;
  reg [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes_shadow;
  reg [CRB_GUARD_W-1:0] regs_erase_guard_shadow;
  reg [CRB_GUARD_W-1:0] regs_alt_erase_guard_shadow;
  reg [CRB_FLT_SAT_W-1:0] regs_flt_sat_shadow;
  reg [CRB_FLT_REG_W-1:0] regs_flt_ta_shadow;
  reg [CRB_FLT_REG_W-1:0] regs_alt_flt_ta_shadow;
  reg [CRB_FLT_REG_W-1:0] regs_flt_drop_shadow;
  reg [CRB_FLT_REG_W-1:0] regs_flt_lol_shadow;
  reg [CRB_FLT_REG_W-1:0] regs_flt_mask_shadow;
  reg [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff_shadow;
  reg [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock_shadow;
  reg regs_flt_ta_comp_shadow;
  reg regs_alt_flt_ta_comp_shadow;
  reg [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge_shadow;
  reg [CRB_CAPT_TAIL_W-1:0] regs_capt_tail_shadow;

  // COEFFICIENT WORDS
  // The ten coefficient words are decoded by their index inside the block.
  localparam WORD_LSB = $clog2(CRB_APB_STRB_W);
  localparam COEF_BLOCK_LSB = WORD_LSB + COEF_INDEX_W;
  localparam [CRB_APB_ADDR_W-1:0] COEF_BLOCK_MASK = {CRB_APB_ADDR_W{1'b1}} << COEF_BLOCK_LSB;
  wire regs_coef_dec_hit =
      ((regs_dec_addr & COEF_BLOCK_MASK) == CRB_REG_EQ_COEF0) &&
      (regs_dec_addr[COEF_BLOCK_LSB-1:WORD_LSB] < CRB_FIR_TAPS);
  wire regs_coef_hit =
      ((regs_addr & COEF_BLOCK_MASK) == CRB_REG_EQ_COEF0) &&
      (regs_addr[COEF_BLOCK_LSB-1:WORD_LSB] < CRB_FIR_TAPS);
  wire [COEF_INDEX_W-1:0] regs_coef_index = regs_addr[COEF_BLOCK_LSB-1:WORD_LSB];
  wire [CRB_FIR_COEF_W-1:0] regs_coef_shadow_word =
      regs_eq_coef_shadow[regs_coef_index*CRB_FIR_COEF_W+:CRB_FIR_COEF_W];

  // ADDRESS DECODE
  always @(*) begin
    case (regs_dec_addr)
      CRB_REG_FE_GAIN, CRB_REG_FE_OFFSET, CRB_REG_FE_AGC, CRB_REG_FE_BLW,
      CRB_REG_EQ_TARGET, CRB_REG_EQ_LMS, CRB_REG_EQ_ADAPT_MASK, CRB_REG_ADAPT_START,
      CRB_REG_TR_CTRL, CRB_REG_TR_PHASE, CRB_REG_TR_FREQ, CRB_REG_TR_GAIN_ACQ,
      CRB_REG_TR_GAIN_TRK, CRB_REG_TR_SWITCH, CRB_REG_TR_ZPS_TARGET, CRB_REG_TR_LOCK,
      CRB_REG_VIT_MASK, CRB_REG_VIT_CTRL,
      CRB_REG_SYNC_PATTERN, CRB_REG_SYNC_CTRL, CRB_REG_SYNC_WIN_START,
      CRB_REG_SYNC_WIN_LEN, CRB_REG_SECTOR_BYTES, CRB_REG_ERASE_GUARD,
      CRB_REG_FLT_SAT, CRB_REG_FLT_TA, CRB_REG_FLT_DROP, CRB_REG_FLT_LOL,
      CRB_REG_FLT_MASK, CRB_REG_FLT_HOLDOFF, CRB_REG_FLT_AUTOLOCK,
      CRB_REG_FLT_TA_COMP, CRB_REG_FLT_SPAN_MERGE, CRB_REG_CAPT_TAIL,
      CRB_REG_ALT_FE_GAIN, CRB_REG_ALT_FE_OFFSET, CRB_REG_ALT_FE_AGC,
      CRB_REG_ALT_FE_BLW, CRB_REG_ALT_FLT_TA, CRB_REG_ALT_FLT_TA_COMP,
      CRB_REG_ALT_EQ_LMS, CRB_REG_ALT_EQ_ADAPT_MASK, CRB_REG_ALT_SYNC_TOL,
      CRB_REG_ALT_ERASE_GUARD, CRB_REG_ALT_TR_MODE, CRB_REG_ALT_TR_GAIN_ACQ,
      CRB_REG_ALT_TR_GAIN_TRK, CRB_REG_ALT_SPAN:
      regs_set_hit = 1'b1;
      default: regs_set_hit = regs_coef_dec_hit;
    endcase
  end

  // READ MUX
  always @(*) begin
    regs_set_rdata = {CRB_APB_DATA_W{1'b0}};
    case (regs_addr)
      CRB_REG_FE_GAIN: regs_set_rdata[CRB_FE_GAIN_W-1:0] = regs_fe_gain_shadow;
      CRB_REG_FE_OFFSET: regs_set_rdata[CRB_FE_OFFSET_W-1:0] = regs_fe_offset_shadow;
      CRB_REG_FE_AGC: regs_set_rdata[CRB_FE_LOOP_W-1:0] = regs_fe_agc_shadow;
      CRB_REG_FE_BLW: regs_set_rdata[CRB_FE_LOOP_W-1:0] = regs_fe_blw_shadow;
      CRB_REG_EQ_TARGET: regs_set_rdata = regs_eq_target_shadow;
      CRB_REG_EQ_LMS: regs_set_rdata[CRB_EQ_LMS_W-1:0] = regs_eq_lms_shadow;
      CRB_REG_EQ_ADAPT_MASK: regs_set_rdata[CRB_FIR_TAPS-1:0] = regs_eq_adapt_mask_shadow;
      CRB_REG_ADAPT_START: regs_set_rdata[CRB_TR_SWITCH_W-1:0] = regs_adapt_start_shadow;
      CRB_REG_TR_CTRL: regs_set_rdata[CRB_TR_CTRL_W-1:0] = regs_tr_ctrl_shadow;
      CRB_REG_TR_PHASE: regs_set_rdata[CRB_PHASE_W-1:0] = regs_tr_phase_shadow;
      CRB_REG_TR_FREQ: regs_set_rdata[CRB_FREQ_W-1:0] = regs_tr_freq_shadow;
      CRB_REG_TR_GAIN_ACQ: regs_set_rdata[CRB_TR_GAIN_REG_W-1:0] = regs_tr_gain_acq_shadow;
      CRB_REG_TR_GAIN_TRK: regs_set_rdata[CRB_TR_GAIN_REG_W-1:0] = regs_tr_gain_trk_shadow;
      CRB_REG_TR_SWITCH: regs_set_rdata[CRB_TR_SWITCH_W-1:0] = regs_tr_switch_shadow;
      CRB_REG_TR_ZPS_TARGET: regs_set_rdata[CRB_PHASE_W-1:0] = regs_tr_zps_target_shadow;
      CRB_REG_TR_LOCK: regs_set_rdata[CRB_TR_LOCK_W-1:0] = regs_tr_lock_shadow;
      CRB_REG_VIT_MASK: regs_set_rdata[CRB_VIT_MASK_W-1:0] = regs_vit_mask_shadow;
      CRB_REG_VIT_CTRL: regs_set_rdata[CRB_VIT_SHIFT_W-1:0] = regs_vit_bm_shift_shadow;
      CRB_REG_SYNC_PATTERN: regs_set_rdata = regs_sync_pattern_shadow;
      CRB_REG_SYNC_CTRL: begin
        regs_set_rdata[CRB_SYNC_LEN_W-1:0] = regs_sync_len_shadow;
        regs_set_rdata[SYNC_TOL_LSB+:CRB_SYNC_TOL_W] = regs_sync_tol_shadow;
      end
      CRB_REG_SYNC_WIN_START: regs_set_rdata[CRB_SYNC_WIN_W-1:0] = regs_sync_win_start_shadow;
      CRB_REG_SYNC_WIN_LEN: regs_set_rdata[CRB_SYNC_WIN_W-1:0] = regs_sync_win_len_shadow;
      CRB_REG_SECTOR_BYTES: regs_set_rdata[CRB_SECTOR_BYTES_W-1:0] = regs_sector_bytes_shadow;
      CRB_REG_ERASE_GUARD: regs_set_rdata[CRB_GUARD_W-1:0] = regs_erase_guard_shadow;
      CRB_REG_FLT_SAT: regs_set_rdata[CRB_FLT_SAT_W-1:0] = regs_flt_sat_shadow;
      CRB_REG_FLT_TA: regs_set_rdata = regs_flt_ta_shadow;
      CRB_REG_FLT_DROP: regs_set_rdata = regs_flt_drop_shadow;
      CRB_REG_FLT_LOL: regs_set_rdata = regs_flt_lol_shadow;
      CRB_REG_FLT_MASK: regs_set_rdata = regs_flt_mask_shadow;
      CRB_REG_FLT_HOLDOFF: regs_set_rdata[CRB_FLT_HOLDOFF_W-1:0] = regs_flt_holdoff_shadow;
      CRB_REG_FLT_AUTOLOCK: regs_set_rdata[CRB_FLT_AUTOLOCK_W-1:0] = regs_flt_autolock_shadow;
      CRB_REG_FLT_TA_COMP: regs_set_rdata[0] = regs_flt_ta_comp_shadow;
      CRB_REG_FLT_SPAN_MERGE: regs_set_rdata[CRB_FLT_MERGE_W-1:0] = regs_flt_span_merge_shadow;
      CRB_REG_CAPT_TAIL: regs_set_rdata[CRB_CAPT_TAIL_W-1:0] = regs_capt_tail_shadow;
      CRB_REG_ALT_FE_GAIN: regs_set_rdata[CRB_FE_GAIN_W-1:0] = regs_alt_fe_gain_shadow;
      CRB_REG_ALT_FE_OFFSET: regs_set_rdata[CRB_FE_OFFSET_W-1:0] = regs_alt_fe_offset_shadow;
      CRB_REG_ALT_FE_AGC: regs_set_rdata[CRB_FE_LOOP_W-1:0] = regs_alt_fe_agc_shadow;
      CRB_REG_ALT_FE_BLW: regs_set_rdata[CRB_FE_LOOP_W-1:0] = regs_alt_fe_blw_shadow;
      CRB_REG_ALT_FLT_TA: regs_set_rdata = regs_alt_flt_ta_shadow;
      CRB_REG_ALT_FLT_TA_COMP: regs_set_rdata[0] = regs_alt_flt_ta_comp_shadow;
      CRB_REG_ALT_EQ_LMS: regs_set_rdata[CRB_EQ_LMS_W-1:0] = regs_alt_eq_lms_shadow;
      CRB_REG_ALT_EQ_ADAPT_MASK: regs_set_rdata[CRB_FIR_TAPS-1:0] = regs_alt_eq_adapt_mask_shadow;
      CRB_REG_ALT_SYNC_TOL: regs_set_rdata[CRB_SYNC_TOL_W-1:0] = regs_alt_sync_tol_shadow;
      CRB_REG_ALT_ERASE_GUARD: regs_set_rdata[CRB_GUARD_W-1:0] = regs_alt_erase_guard_shadow;
      CRB_REG_ALT_TR_MODE: regs_set_rdata[CRB_TR_MODE_W-1:0] = regs_alt_tr_mode_shadow;
      CRB_REG_ALT_TR_GAIN_ACQ: regs_set_rdata[CRB_TR_GAIN_REG_W-1:0] = regs_alt_tr_gain_acq_shadow;
      CRB_REG_ALT_TR_GAIN_TRK: regs_set_rdata[CRB_TR_GAIN_REG_W-1:0] = regs_alt_tr_gain_trk_shadow;
      CRB_REG_ALT_SPAN: regs_set_rdata[CRB_ALT_SPAN_W-1:0] = regs_alt_span_shadow;
      default: begin
        if (regs_coef_hit) begin
          regs_set_rdata[CRB_FIR_COEF_W-1:0] = regs_coef_shadow_word;
        end
      end
    endcase
  end

  // TIMING MODE WRITE
  // Code 3 is not a mode, so a write of it stores automatic.
  wire [CRB_TR_MODE_W-1:0] regs_tr_mode_merged = regs_wr_word[CRB_TR_MODE_W-1:0];
  wire [CRB_TR_MODE_W-1:0] regs_tr_mode_written =
      (regs_tr_mode_merged == {CRB_TR_MODE_W{1'b1}}) ? CRB_TR_MODE_AUTO : regs_tr_mode_merged;

  // SHADOW WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fe_gain_shadow <= CRB_DEF_FE_GAIN;
      regs_fe_offset_shadow <= CRB_DEF_FE_OFFSET;
      regs_fe_agc_shadow <= CRB_DEF_FE_AGC;
      regs_fe_blw_shadow <= CRB_DEF_FE_BLW;
      regs_alt_fe_gain_shadow <= CRB_DEF_FE_GAIN;
      regs_alt_fe_offset_shadow <= CRB_DEF_FE_OFFSET;
      regs_alt_fe_agc_shadow <= CRB_DEF_FE_AGC;
      regs_alt_fe_blw_shadow <= CRB_DEF_FE_BLW;
      regs_eq_coef_shadow <= EQ_COEF_DEF;
      regs_eq_target_shadow <= CRB_DEF_TARGET;
      regs_eq_lms_shadow <= CRB_DEF_EQ_LMS;
      regs_alt_eq_lms_shadow <= CRB_DEF_EQ_LMS;
      regs_eq_adapt_mask_shadow <= CRB_DEF_EQ_ADAPT_MASK;
      regs_adapt_start_shadow <= CRB_DEF_ADAPT_START;
      regs_alt_eq_adapt_mask_shadow <= CRB_DEF_EQ_ADAPT_MASK;
      regs_tr_ctrl_shadow <= CRB_DEF_TR_CTRL;
      regs_tr_phase_shadow <= {CRB_PHASE_W{1'b0}};
      regs_tr_freq_shadow <= {CRB_FREQ_W{1'b0}};
      regs_tr_gain_acq_shadow <= CRB_DEF_TR_GAIN_ACQ;
      regs_tr_gain_trk_shadow <= CRB_DEF_TR_GAIN_TRK;
      regs_tr_switch_shadow <= CRB_DEF_TR_SWITCH;
      regs_tr_zps_target_shadow <= {CRB_PHASE_W{1'b0}};
      regs_tr_lock_shadow <= CRB_DEF_TR_LOCK;
      regs_alt_tr_mode_shadow <= CRB_DEF_ALT_TR_MODE;
      regs_alt_tr_gain_acq_shadow <= CRB_DEF_ALT_TR_GAIN_ACQ;
      regs_alt_tr_gain_trk_shadow <= CRB_DEF_ALT_TR_GAIN_TRK;
      regs_alt_span_shadow <= CRB_DEF_ALT_SPAN;
      regs_vit_mask_shadow <= CRB_DEF_VIT_MASK;
      regs_vit_bm_shift_shadow <= CRB_DEF_VIT_BM_SHIFT;
      regs_sync_pattern_shadow <= CRB_DEF_SYNC_PATTERN;
      regs_sync_len_shadow <= CRB_DEF_SYNC_LEN;
      regs_sync_tol_shadow <= CRB_DEF_SYNC_TOL;
      regs_alt_sync_tol_shadow <= CRB_DEF_SYNC_TOL;
      regs_sync_win_start_shadow <= CRB_DEF_SYNC_WIN_START;
      regs_sync_win_len_shadow <= CRB_DEF_SYNC_WIN_LEN;
      regs_sector_bytes_shadow <= CRB_DEF_SECTOR_BYTES;
      regs_erase_guard_shadow <= CRB_DEF_ERASE_GUARD;
      regs_alt_erase_guard_shadow <= CRB_DEF_ERASE_GUARD;
      regs_flt_sat_shadow <= CRB_DEF_FLT_SAT;
      regs_flt_ta_shadow <= CRB_DEF_FLT_TA;
      regs_alt_flt_ta_shadow <= CRB_DEF_FLT_TA;
      regs_flt_drop_shadow <= CRB_DEF_FLT_DROP;
      regs_flt_lol_shadow <= CRB_DEF_FLT_LOL;
      regs_flt_mask_shadow <= CRB_DEF_FLT_MASK;
      regs_flt_holdoff_shadow <= CRB_DEF_FLT_HOLDOFF;
      regs_flt_autolock_shadow <= CRB_DEF_FLT_AUTOLOCK;
      regs_flt_ta_comp_shadow <= CRB_DEF_FLT_TA_COMP;
      regs_alt_flt_ta_comp_shadow <= CRB_DEF_FLT_TA_COMP;
      regs_flt_span_merge_shadow <= CRB_DEF_FLT_SPAN_MERGE;
      regs_capt_tail_shadow <= CRB_DEF_CAPT_TAIL;
    end else if (regs_wr_fire) begin
      case (regs_addr)
        CRB_REG_FE_GAIN: regs_fe_gain_shadow <= regs_wr_word[CRB_FE_GAIN_W-1:0];
        CRB_REG_FE_OFFSET: regs_fe_offset_shadow <= regs_wr_word[CRB_FE_OFFSET_W-1:0];
        CRB_REG_FE_AGC: regs_fe_agc_shadow <= regs_wr_word[CRB_FE_LOOP_W-1:0] & LOOP_MASK;
        CRB_REG_FE_BLW: regs_fe_blw_shadow <= regs_wr_word[CRB_FE_LOOP_W-1:0] & LOOP_MASK;
        CRB_REG_EQ_TARGET: regs_eq_target_shadow <= regs_wr_word[TARGET_BUS_W-1:0];
        CRB_REG_EQ_LMS: regs_eq_lms_shadow <= regs_wr_word[CRB_EQ_LMS_W-1:0];
        CRB_REG_EQ_ADAPT_MASK: regs_eq_adapt_mask_shadow <= regs_wr_word[CRB_FIR_TAPS-1:0];
        CRB_REG_ADAPT_START: regs_adapt_start_shadow <= regs_wr_word[CRB_TR_SWITCH_W-1:0];
        CRB_REG_TR_CTRL: regs_tr_ctrl_shadow <= regs_wr_word[CRB_TR_CTRL_W-1:0];
        CRB_REG_TR_PHASE: regs_tr_phase_shadow <= regs_wr_word[CRB_PHASE_W-1:0];
        CRB_REG_TR_FREQ: regs_tr_freq_shadow <= regs_wr_word[CRB_FREQ_W-1:0];
        CRB_REG_TR_GAIN_ACQ:
        regs_tr_gain_acq_shadow <= regs_wr_word[CRB_TR_GAIN_REG_W-1:0] & TR_GAIN_MASK;
        CRB_REG_TR_GAIN_TRK:
        regs_tr_gain_trk_shadow <= regs_wr_word[CRB_TR_GAIN_REG_W-1:0] & TR_GAIN_MASK;
        CRB_REG_TR_SWITCH: regs_tr_switch_shadow <= regs_wr_word[CRB_TR_SWITCH_W-1:0];
        CRB_REG_TR_ZPS_TARGET: regs_tr_zps_target_shadow <= regs_wr_word[CRB_PHASE_W-1:0];
        CRB_REG_TR_LOCK: regs_tr_lock_shadow <= regs_wr_word[CRB_TR_LOCK_W-1:0];
        CRB_REG_VIT_MASK: regs_vit_mask_shadow <= regs_wr_word[CRB_VIT_MASK_W-1:0];
        CRB_REG_VIT_CTRL: regs_vit_bm_shift_shadow <= regs_wr_word[CRB_VIT_SHIFT_W-1:0];
        CRB_REG_SYNC_PATTERN: regs_sync_pattern_shadow <= regs_wr_word[CRB_SYNC_PAT_W-1:0];
        CRB_REG_SYNC_CTRL: begin
          regs_sync_len_shadow <= regs_wr_word[CRB_SYNC_LEN_W-1:0];
          regs_sync_tol_shadow <= regs_wr_word[SYNC_TOL_LSB+:CRB_SYNC_TOL_W];
        end
        CRB_REG_SYNC_WIN_START: regs_sync_win_start_shadow <= regs_wr_word[CRB_SYNC_WIN_W-1:0];
        CRB_REG_SYNC_WIN_LEN: regs_sync_win_len_shadow <= regs_wr_word[CRB_SYNC_WIN_W-1:0];
        CRB_REG_SECTOR_BYTES: regs_sector_bytes_shadow <= regs_wr_word[CRB_SECTOR_BYTES_W-1:0];
        CRB_REG_ERASE_GUARD: regs_erase_guard_shadow <= regs_wr_word[CRB_GUARD_W-1:0];
        CRB_REG_FLT_SAT: regs_flt_sat_shadow <= regs_wr_word[CRB_FLT_SAT_W-1:0];
        CRB_REG_FLT_TA: regs_flt_ta_shadow <= regs_wr_word[CRB_FLT_REG_W-1:0] & FLT_TA_MASK;
        CRB_REG_FLT_DROP: regs_flt_drop_shadow <= regs_wr_word[CRB_FLT_REG_W-1:0] & FLT_DROP_MASK;
        CRB_REG_FLT_LOL: regs_flt_lol_shadow <= regs_wr_word[CRB_FLT_REG_W-1:0];
        CRB_REG_FLT_MASK: regs_flt_mask_shadow <= regs_wr_word[CRB_FLT_REG_W-1:0] & FLT_MASK_MASK;
        CRB_REG_FLT_HOLDOFF: regs_flt_holdoff_shadow <= regs_wr_word[CRB_FLT_HOLDOFF_W-1:0];
        CRB_REG_FLT_AUTOLOCK: regs_flt_autolock_shadow <= regs_wr_word[CRB_FLT_AUTOLOCK_W-1:0];
        CRB_REG_FLT_TA_COMP: regs_flt_ta_comp_shadow <= regs_wr_word[0];
        CRB_REG_FLT_SPAN_MERGE: regs_flt_span_merge_shadow <= regs_wr_word[CRB_FLT_MERGE_W-1:0];
        CRB_REG_CAPT_TAIL: regs_capt_tail_shadow <= regs_wr_word[CRB_CAPT_TAIL_W-1:0];
        CRB_REG_ALT_FE_GAIN: regs_alt_fe_gain_shadow <= regs_wr_word[CRB_FE_GAIN_W-1:0];
        CRB_REG_ALT_FE_OFFSET: regs_alt_fe_offset_shadow <= regs_wr_word[CRB_FE_OFFSET_W-1:0];
        CRB_REG_ALT_FE_AGC: regs_alt_fe_agc_shadow <= regs_wr_word[CRB_FE_LOOP_W-1:0] & LOOP_MASK;
        CRB_REG_ALT_FE_BLW: regs_alt_fe_blw_shadow <= regs_wr_word[CRB_FE_LOOP_W-1:0] & LOOP_MASK;
        CRB_REG_ALT_FLT_TA: regs_alt_flt_ta_shadow <= regs_wr_word[CRB_FLT_REG_W-1:0] & FLT_TA_MASK;
        CRB_REG_ALT_FLT_TA_COMP: regs_alt_flt_ta_comp_shadow <= regs_wr_word[0];
        CRB_REG_ALT_EQ_LMS: regs_alt_eq_lms_shadow <= regs_wr_word[CRB_EQ_LMS_W-1:0];
        CRB_REG_ALT_EQ_ADAPT_MASK: regs_alt_eq_adapt_mask_shadow <= regs_wr_word[CRB_FIR_TAPS-1:0];
        CRB_REG_ALT_SYNC_TOL: regs_alt_sync_tol_shadow <= regs_wr_word[CRB_SYNC_TOL_W-1:0];
        CRB_REG_ALT_ERASE_GUARD: regs_alt_erase_guard_shadow <= regs_wr_word[CRB_GUARD_W-1:0];
        CRB_REG_ALT_TR_MODE: regs_alt_tr_mode_shadow <= regs_tr_mode_written;
        CRB_REG_ALT_TR_GAIN_ACQ:
        regs_alt_tr_gain_acq_shadow <= regs_wr_word[CRB_TR_GAIN_REG_W-1:0] & TR_GAIN_MASK;
        CRB_REG_ALT_TR_GAIN_TRK:
        regs_alt_tr_gain_trk_shadow <= regs_wr_word[CRB_TR_GAIN_REG_W-1:0] & TR_GAIN_MASK;
        CRB_REG_ALT_SPAN: regs_alt_span_shadow <= regs_wr_word[CRB_ALT_SPAN_W-1:0] & ALT_SPAN_MASK;
        default: begin
          if (regs_coef_hit) begin
            regs_eq_coef_shadow[regs_coef_index*CRB_FIR_COEF_W+:CRB_FIR_COEF_W] <=
                regs_wr_word[CRB_FIR_COEF_W-1:0];
          end
        end
      endcase
    end
  end

  // TABLE WRITTEN SINCE THE LAST COMMIT
  // A coefficient write in the clock of a commit belongs to the next commit,
  // as its value does.
  reg regs_eq_coef_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_eq_coef_written <= 1'b0;
    end else if (regs_wr_fire && regs_coef_hit) begin
      regs_eq_coef_written <= 1'b1;
    end else if (regs_commit_apply) begin
      regs_eq_coef_written <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_eq_reload <= 1'b0;
    end else begin
      regs_eq_reload <= regs_commit_apply && regs_eq_coef_written;
    end
  end

  // ACTIVE COPY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fe_gain <= CRB_DEF_FE_GAIN;
      regs_fe_offset <= CRB_DEF_FE_OFFSET;
      regs_fe_agc <= CRB_DEF_FE_AGC;
      regs_fe_blw <= CRB_DEF_FE_BLW;
      regs_alt_fe_gain <= CRB_DEF_FE_GAIN;
      regs_alt_fe_offset <= CRB_DEF_FE_OFFSET;
      regs_alt_fe_agc <= CRB_DEF_FE_AGC;
      regs_alt_fe_blw <= CRB_DEF_FE_BLW;
      regs_eq_coef <= EQ_COEF_DEF;
      regs_eq_target <= CRB_DEF_TARGET;
      regs_eq_lms <= CRB_DEF_EQ_LMS;
      regs_alt_eq_lms <= CRB_DEF_EQ_LMS;
      regs_eq_adapt_mask <= CRB_DEF_EQ_ADAPT_MASK;
      regs_adapt_start <= CRB_DEF_ADAPT_START;
      regs_alt_eq_adapt_mask <= CRB_DEF_EQ_ADAPT_MASK;
      regs_tr_ctrl <= CRB_DEF_TR_CTRL;
      regs_tr_phase <= {CRB_PHASE_W{1'b0}};
      regs_tr_freq <= {CRB_FREQ_W{1'b0}};
      regs_tr_gain_acq <= CRB_DEF_TR_GAIN_ACQ;
      regs_tr_gain_trk <= CRB_DEF_TR_GAIN_TRK;
      regs_tr_switch <= CRB_DEF_TR_SWITCH;
      regs_tr_zps_target <= {CRB_PHASE_W{1'b0}};
      regs_tr_lock <= CRB_DEF_TR_LOCK;
      regs_alt_tr_mode <= CRB_DEF_ALT_TR_MODE;
      regs_alt_tr_gain_acq <= CRB_DEF_ALT_TR_GAIN_ACQ;
      regs_alt_tr_gain_trk <= CRB_DEF_ALT_TR_GAIN_TRK;
      regs_alt_span <= CRB_DEF_ALT_SPAN;
      regs_vit_mask <= CRB_DEF_VIT_MASK;
      regs_vit_bm_shift <= CRB_DEF_VIT_BM_SHIFT;
      regs_sync_pattern <= CRB_DEF_SYNC_PATTERN;
      regs_sync_len <= CRB_DEF_SYNC_LEN;
      regs_sync_tol <= CRB_DEF_SYNC_TOL;
      regs_alt_sync_tol <= CRB_DEF_SYNC_TOL;
      regs_sync_win_start <= CRB_DEF_SYNC_WIN_START;
      regs_sync_win_len <= CRB_DEF_SYNC_WIN_LEN;
      regs_sector_bytes <= CRB_DEF_SECTOR_BYTES;
      regs_erase_guard <= CRB_DEF_ERASE_GUARD;
      regs_alt_erase_guard <= CRB_DEF_ERASE_GUARD;
      regs_flt_sat <= CRB_DEF_FLT_SAT;
      regs_flt_ta <= CRB_DEF_FLT_TA;
      regs_alt_flt_ta <= CRB_DEF_FLT_TA;
      regs_flt_drop <= CRB_DEF_FLT_DROP;
      regs_flt_lol <= CRB_DEF_FLT_LOL;
      regs_flt_mask <= CRB_DEF_FLT_MASK;
      regs_flt_holdoff <= CRB_DEF_FLT_HOLDOFF;
      regs_flt_autolock <= CRB_DEF_FLT_AUTOLOCK;
      regs_flt_ta_comp <= CRB_DEF_FLT_TA_COMP;
      regs_alt_flt_ta_comp <= CRB_DEF_FLT_TA_COMP;
      regs_flt_span_merge <= CRB_DEF_FLT_SPAN_MERGE;
      regs_capt_tail <= CRB_DEF_CAPT_TAIL;
    end else if (regs_commit_apply) begin
      regs_fe_gain <= regs_fe_gain_shadow;
      regs_fe_offset <= regs_fe_offset_shadow;
      regs_fe_agc <= regs_fe_agc_shadow;
      regs_fe_blw <= regs_fe_blw_shadow;
      regs_alt_fe_gain <= regs_alt_fe_gain_shadow;
      regs_alt_fe_offset <= regs_alt_fe_offset_shadow;
      regs_alt_fe_agc <= regs_alt_fe_agc_shadow;
      regs_alt_fe_blw <= regs_alt_fe_blw_shadow;
      regs_eq_coef <= regs_eq_coef_shadow;
      regs_eq_target <= regs_eq_target_shadow;
      regs_eq_lms <= regs_eq_lms_shadow;
      regs_alt_eq_lms <= regs_alt_eq_lms_shadow;
      regs_eq_adapt_mask <= regs_eq_adapt_mask_shadow;
      regs_adapt_start <= regs_adapt_start_shadow;
      regs_alt_eq_adapt_mask <= regs_alt_eq_adapt_mask_shadow;
      regs_tr_ctrl <= regs_tr_ctrl_shadow;
      regs_tr_phase <= regs_tr_phase_shadow;
      regs_tr_freq <= regs_tr_freq_shadow;
      regs_tr_gain_acq <= regs_tr_gain_acq_shadow;
      regs_tr_gain_trk <= regs_tr_gain_trk_shadow;
      regs_tr_switch <= regs_tr_switch_shadow;
      regs_tr_zps_target <= regs_tr_zps_target_shadow;
      regs_tr_lock <= regs_tr_lock_shadow;
      regs_alt_tr_mode <= regs_alt_tr_mode_shadow;
      regs_alt_tr_gain_acq <= regs_alt_tr_gain_acq_shadow;
      regs_alt_tr_gain_trk <= regs_alt_tr_gain_trk_shadow;
      regs_alt_span <= regs_alt_span_shadow;
      regs_vit_mask <= regs_vit_mask_shadow;
      regs_vit_bm_shift <= regs_vit_bm_shift_shadow;
      regs_sync_pattern <= regs_sync_pattern_shadow;
      regs_sync_len <= regs_sync_len_shadow;
      regs_sync_tol <= regs_sync_tol_shadow;
      regs_alt_sync_tol <= regs_alt_sync_tol_shadow;
      regs_sync_win_start <= regs_sync_win_start_shadow;
      regs_sync_win_len <= regs_sync_win_len_shadow;
      regs_sector_bytes <= regs_sector_bytes_shadow;
      regs_erase_guard <= regs_erase_guard_shadow;
      regs_alt_erase_guard <= regs_alt_erase_guard_shadow;
      regs_flt_sat <= regs_flt_sat_shadow;
      regs_flt_ta <= regs_flt_ta_shadow;
      regs_alt_flt_ta <= regs_alt_flt_ta_shadow;
      regs_flt_drop <= regs_flt_drop_shadow;
      regs_flt_lol <= regs_flt_lol_shadow;
      regs_flt_mask <= regs_flt_mask_shadow;
      regs_flt_holdoff <= regs_flt_holdoff_shadow;
      regs_flt_autolock <= regs_flt_autolock_shadow;
      regs_flt_ta_comp <= regs_flt_ta_comp_shadow;
      regs_alt_flt_ta_comp <= regs_alt_flt_ta_comp_shadow;
      regs_flt_span_merge <= regs_flt_span_merge_shadow;
      regs_capt_tail <= regs_capt_tail_shadow;
    end
  end

endmodule
