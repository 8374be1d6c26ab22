// Cranesbill-RDC read-channel data path top level.
module crb_rdc (
    clk,
    rst_n,
    adc_data,
    read_gate,
    phase_word,
    dec_nrz,
    dec_erasure,
    dec_valid,
    dec_first,
    dec_last,
    dec_replay,
    dec_abort,
    dec_tag,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"


  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] adc_data;
  input wire read_gate;
  output wire [CRB_PHASE_W-1:0] phase_word;
  output wire [CRB_LANES-1:0] dec_nrz;
  output wire [CRB_LANES-1:0] dec_erasure;
  output wire dec_valid;
  output wire dec_first;
  output wire dec_last;
  output wire dec_replay;
  output wire dec_abort;
  output wire [CRB_TAG_W-1:0] dec_tag;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [CRB_APB_ADDR_W-1:0] paddr;
  input wire [CRB_APB_DATA_W-1:0] pwdata;
  input wire [CRB_APB_STRB_W-1:0] pstrb;
  input wire [CRB_APB_PROT_W-1:0] pprot;
  output wire [CRB_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // RESET
  wire rst_sync_n;

  // ACTIVE SETTINGS
  wire regs_capture_en;
  wire regs_auto_retry;
  wire regs_auto_release;
  wire regs_cmd_valid;
  wire [CRB_CMD_OP_W-1:0] regs_cmd_op;
  wire [CRB_TAG_W-1:0] regs_cmd_tag;
  wire regs_commit_pending;
  wire [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  wire [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  wire [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  wire [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  wire [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  wire [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  wire [CRB_FIR_TAPS*CRB_FIR_COEF_W-1:0] regs_eq_coef;
  wire regs_eq_reload;
  wire [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] regs_eq_target;
  wire [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  wire [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  wire [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  wire [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  wire [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  wire [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] regs_fdts_trit;
  wire [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] regs_fdts_base;
  wire [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] regs_fdts_fb;
  wire [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] regs_fdts_code;
  wire [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] regs_fdts_ctx;
  wire [CRB_TR_CTRL_W-1:0] regs_tr_ctrl;
  wire [CRB_PHASE_W-1:0] regs_tr_phase;
  wire [CRB_FREQ_W-1:0] regs_tr_freq;
  wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_acq;
  wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_trk;
  wire [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  wire [CRB_PHASE_W-1:0] regs_tr_zps_target;
  wire [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  wire [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq;
  wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk;
  wire [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  wire [CRB_VIT_MASK_W-1:0] regs_vit_mask;
  wire [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift;
  wire [CRB_SYNC_PAT_W-1:0] regs_sync_pattern;
  wire [CRB_SYNC_LEN_W-1:0] regs_sync_len;
  wire [CRB_SYNC_TOL_W-1:0] regs_sync_tol;
  wire [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol;
  wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_start;
  wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_len;
  wire [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes;
  wire [CRB_GUARD_W-1:0] regs_erase_guard;
  wire [CRB_GUARD_W-1:0] regs_alt_erase_guard;
  wire [CRB_FLT_SAT_W-1:0] regs_flt_sat;
  wire [CRB_FLT_REG_W-1:0] regs_flt_ta;
  wire [CRB_FLT_REG_W-1:0] regs_alt_flt_ta;
  wire [CRB_FLT_REG_W-1:0] regs_flt_drop;
  wire [CRB_FLT_REG_W-1:0] regs_flt_lol;
  wire [CRB_FLT_REG_W-1:0] regs_flt_mask;
  wire [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  wire [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock;
  wire regs_flt_ta_comp;
  wire regs_alt_flt_ta_comp;
  wire [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  wire [CRB_CAPT_TAIL_W-1:0] regs_capt_tail;

  // SEQUENCER AND REPLAY CONTROL
  wire [CRB_ADC_BUS_W-1:0] frc_adc_data;
  wire [CRB_RPL_BUS_W-1:0] frc_rpl_data;
  wire [CRB_LANES-1:0] frc_rpl_fullscale;
  wire frc_rpl_retimed;
  wire [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  wire [CRB_BEAT_IDX_W-1:0] frc_sect_beats;
  wire [CRB_LIVE_PHASE_W-1:0] frc_slew_live;
  wire [CRB_SB_W-1:0] frc_sb;
  wire frc_beat_fault;
  wire frc_lol_erase;
  wire [CRB_FREEZE_W-1:0] frc_freeze;
  wire frc_estimate_freeze;
  wire frc_ta_beat;
  wire frc_ta_mode;
  wire frc_preempt;
  wire frc_drained;
  wire frc_replaying;
  wire frc_late_event;
  wire frc_in_sector;
  wire [CRB_TAG_W-1:0] frc_next_tag;
  wire [CRB_BUF_STATE_W-1:0] frc_buf_state;
  wire frc_replay_pending;
  wire [CRB_TAG_W-1:0] frc_buf_tag;
  wire [CRB_BUF_ERR_W-1:0] frc_buf_err;
  wire frc_replay_done;
  wire [CRB_FAULT_KINDS_W-1:0] frc_fault_kinds;
  wire frc_span_overflow;
  wire frc_sect_retimed;
  wire frc_capt_lock_lost;
  wire frc_capt_span_overflow;
  wire [CRB_SPAN_COUNT_W-1:0] frc_span_count;

  // REPLAY STREAM AND INTERPOLATOR
  wire frc_raw_valid;
  wire [CRB_ADC_BUS_W-1:0] frc_raw_data;
  wire [CRB_BEAT_IDX_W-1:0] frc_raw_beat;
  wire frc_raw_last;
  wire [CRB_LIVE_PHASE_W-1:0] frc_raw_live;
  wire frc_pass_start;
  wire frc_pass_retimed;
  wire frc_pass_abort;
  wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_first;
  wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_last;
  wire [CRB_SPANS-1:0] frc_span_valid;
  wire itp_raw_ready;
  wire itp_valid;
  wire itp_sos;
  wire itp_eos;
  wire [CRB_RPL_BUS_W-1:0] itp_data;
  wire [CRB_LANES-1:0] itp_fullscale;
  wire itp_span;

  // REPLAY BUFFER RAM
  wire ram_ce;
  wire ram_we;
  wire [CRB_RAM_ADDR_W-1:0] ram_addr;
  wire [CRB_RAM_DATA_W-1:0] ram_wdata;
  wire [CRB_RAM_DATA_W-1:0] ram_rdata;

  // FRONT END
  wire [CRB_FE_BUS_W-1:0] sfe_data;
  wire [CRB_SB_W-1:0] sfe_sb;
  wire [CRB_LANES-1:0] sfe_fullscale;
  wire [CRB_FE_ENV_W-1:0] sfe_envelope;
  wire [CRB_FE_BASE_W-1:0] sfe_baseline;
  wire [CRB_FE_GAIN_W-1:0] sfe_gain;
  wire [CRB_FE_BASE_W-1:0] sfe_blw;

  // EQUALIZER
  wire [CRB_EQ_BUS_W-1:0] eq_data;
  wire [CRB_SB_W-1:0] eq_sb;
  wire [CRB_FIR_TAPS*CRB_FIR_COEF_W-1:0] eq_coef;

  // TENTATIVE DETECTOR
  wire [CRB_LANES-1:0] fdts_dec;
  wire [CRB_EQ_BUS_W-1:0] fdts_ideal;
  wire [CRB_ERR_BUS_W-1:0] fdts_err;
  wire [CRB_EQ_BUS_W-1:0] fdts_eq;
  wire [CRB_SB_W-1:0] fdts_sb;

  // TIMING RECOVERY
  wire tr_lock;
  wire tr_lol;
  wire [CRB_FREQ_W-1:0] tr_freq;
  wire [CRB_PHASE_ACC_W-1:0] tr_phase;
  wire tr_slew_done;
  wire tr_seed_take;
  wire [CRB_FREQ_W-1:0] frc_freq_seed;
  wire frc_freq_seed_valid;
  wire [CRB_PHASE_W-1:0] tr_itp_phase;

  // MAIN DETECTOR
  wire [CRB_LANES-1:0] vit_bits;
  wire [CRB_LANES-1:0] vit_erase;
  wire [CRB_SB_W-1:0] vit_sb;

  // SYNC STATUS
  wire sync_done;
  wire sync_found;
  wire sync_miss;
  wire sync_short;
  wire sync_late;
  wire sync_replay;
  wire sync_fault;
  wire sync_abort;
  wire [CRB_TAG_W-1:0] sync_tag;
  wire [CRB_SYNC_WIN_W-1:0] sync_pos;
  wire [CRB_SECTOR_BYTES_W-1:0] sync_bytes;

  // RESET SYNCHRONIZER
  crb_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // REGISTERS
  crb_regs u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .regs_capture_en(regs_capture_en),
      .regs_auto_retry(regs_auto_retry),
      .regs_auto_release(regs_auto_release),
      .regs_cmd_valid(regs_cmd_valid),
      .regs_cmd_op(regs_cmd_op),
      .regs_cmd_tag(regs_cmd_tag),
      .regs_commit_pending(regs_commit_pending),
      .regs_fe_gain(regs_fe_gain),
      .regs_fe_offset(regs_fe_offset),
      .regs_fe_agc(regs_fe_agc),
      .regs_fe_blw(regs_fe_blw),
      .regs_alt_fe_gain(regs_alt_fe_gain),
      .regs_alt_fe_offset(regs_alt_fe_offset),
      .regs_alt_fe_agc(regs_alt_fe_agc),
      .regs_alt_fe_blw(regs_alt_fe_blw),
      .regs_eq_coef(regs_eq_coef),
      .regs_eq_reload(regs_eq_reload),
      .regs_eq_target(regs_eq_target),
      .regs_eq_lms(regs_eq_lms),
      .regs_alt_eq_lms(regs_alt_eq_lms),
      .regs_eq_adapt_mask(regs_eq_adapt_mask),
      .regs_adapt_start(regs_adapt_start),
      .regs_alt_eq_adapt_mask(regs_alt_eq_adapt_mask),
      .regs_fdts_trit(regs_fdts_trit),
      .regs_fdts_base(regs_fdts_base),
      .regs_fdts_fb(regs_fdts_fb),
      .regs_fdts_code(regs_fdts_code),
      .regs_fdts_ctx(regs_fdts_ctx),
      .regs_tr_ctrl(regs_tr_ctrl),
      .regs_tr_phase(regs_tr_phase),
      .regs_tr_freq(regs_tr_freq),
      .regs_tr_gain_acq(regs_tr_gain_acq),
      .regs_tr_gain_trk(regs_tr_gain_trk),
      .regs_tr_switch(regs_tr_switch),
      .regs_tr_zps_target(regs_tr_zps_target),
      .regs_tr_lock(regs_tr_lock),
      .regs_alt_tr_mode(regs_alt_tr_mode),
      .regs_alt_tr_gain_acq(regs_alt_tr_gain_acq),
      .regs_alt_tr_gain_trk(regs_alt_tr_gain_trk),
      .regs_alt_span(regs_alt_span),
      .regs_vit_mask(regs_vit_mask),
      .regs_vit_bm_shift(regs_vit_bm_shift),
      .regs_sync_pattern(regs_sync_pattern),
      .regs_sync_len(regs_sync_len),
      .regs_sync_tol(regs_sync_tol),
      .regs_alt_sync_tol(regs_alt_sync_tol),
      .regs_sync_win_start(regs_sync_win_start),
      .regs_sync_win_len(regs_sync_win_len),
      .regs_sector_bytes(regs_sector_bytes),
      .regs_erase_guard(regs_erase_guard),
      .regs_alt_erase_guard(regs_alt_erase_guard),
      .regs_flt_sat(regs_flt_sat),
      .regs_flt_ta(regs_flt_ta),
      .regs_alt_flt_ta(regs_alt_flt_ta),
      .regs_flt_drop(regs_flt_drop),
      .regs_flt_lol(regs_flt_lol),
      .regs_flt_mask(regs_flt_mask),
      .regs_flt_holdoff(regs_flt_holdoff),
      .regs_flt_autolock(regs_flt_autolock),
      .regs_flt_ta_comp(regs_flt_ta_comp),
      .regs_alt_flt_ta_comp(regs_alt_flt_ta_comp),
      .regs_flt_span_merge(regs_flt_span_merge),
      .regs_capt_tail(regs_capt_tail),
      .frc_drained(frc_drained),
      .frc_replaying(frc_replaying),
      .frc_late_event(frc_late_event),
      .frc_in_sector(frc_in_sector),
      .frc_next_tag(frc_next_tag),
      .frc_buf_state(frc_buf_state),
      .frc_replay_pending(frc_replay_pending),
      .frc_buf_tag(frc_buf_tag),
      .frc_buf_err(frc_buf_err),
      .frc_replay_done(frc_replay_done),
      .frc_fault_kinds(frc_fault_kinds),
      .frc_span_overflow(frc_span_overflow),
      .frc_sect_retimed(frc_sect_retimed),
      .frc_capt_lock_lost(frc_capt_lock_lost),
      .frc_capt_span_overflow(frc_capt_span_overflow),
      .frc_span_count(frc_span_count),
      .sync_done(sync_done),
      .sync_found(sync_found),
      .sync_miss(sync_miss),
      .sync_short(sync_short),
      .sync_late(sync_late),
      .sync_replay(sync_replay),
      .sync_fault(sync_fault),
      .sync_abort(sync_abort),
      .sync_tag(sync_tag),
      .sync_pos(sync_pos),
      .sync_bytes(sync_bytes),
      .sfe_sb(sfe_sb),
      .tr_lock(tr_lock),
      .tr_freq(tr_freq),
      .tr_phase(tr_phase),
      .sfe_gain(sfe_gain),
      .sfe_blw(sfe_blw),
      .eq_coef(eq_coef)
  );

  // SECTOR SEQUENCER AND REPLAY CONTROL
  crb_frc u_frc (
      .clk(clk),
      .rst_n(rst_sync_n),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .regs_capture_en(regs_capture_en),
      .regs_auto_retry(regs_auto_retry),
      .regs_auto_release(regs_auto_release),
      .regs_cmd_valid(regs_cmd_valid),
      .regs_cmd_op(regs_cmd_op),
      .regs_cmd_tag(regs_cmd_tag),
      .regs_commit_pending(regs_commit_pending),
      .regs_flt_sat(regs_flt_sat),
      .regs_flt_ta(regs_flt_ta),
      .regs_alt_flt_ta(regs_alt_flt_ta),
      .regs_flt_drop(regs_flt_drop),
      .regs_flt_mask(regs_flt_mask),
      .regs_flt_holdoff(regs_flt_holdoff),
      .regs_flt_autolock(regs_flt_autolock),
      .regs_flt_ta_comp(regs_flt_ta_comp),
      .regs_alt_flt_ta_comp(regs_alt_flt_ta_comp),
      .regs_flt_span_merge(regs_flt_span_merge),
      .regs_capt_tail(regs_capt_tail),
      .regs_alt_tr_mode(regs_alt_tr_mode),
      .regs_alt_span(regs_alt_span),
      .sfe_sb(sfe_sb),
      .sfe_fullscale(sfe_fullscale),
      .sfe_envelope(sfe_envelope),
      .sfe_baseline(sfe_baseline),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .tr_slew_done(tr_slew_done),
      .tr_phase_word(phase_word),
      .tr_seed_take(tr_seed_take),
      .tr_freq(tr_freq),
      .sync_done(sync_done),
      .sync_miss(sync_miss),
      .sync_replay(sync_replay),
      .sync_tag(sync_tag),
      .sync_abort(sync_abort),
      .dec_last(dec_last),
      .dec_replay(dec_replay),
      .dec_abort(dec_abort),
      .ram_rdata(ram_rdata),
      .itp_raw_ready(itp_raw_ready),
      .itp_valid(itp_valid),
      .itp_sos(itp_sos),
      .itp_eos(itp_eos),
      .itp_data(itp_data),
      .itp_fullscale(itp_fullscale),
      .itp_span(itp_span),
      .frc_adc_data(frc_adc_data),
      .frc_rpl_data(frc_rpl_data),
      .frc_rpl_fullscale(frc_rpl_fullscale),
      .frc_sb(frc_sb),
      .frc_beat_fault(frc_beat_fault),
      .frc_lol_erase(frc_lol_erase),
      .frc_freeze(frc_freeze),
      .frc_estimate_freeze(frc_estimate_freeze),
      .frc_ta_beat(frc_ta_beat),
      .frc_ta_mode(frc_ta_mode),
      .frc_preempt(frc_preempt),
      .frc_drained(frc_drained),
      .frc_replaying(frc_replaying),
      .frc_late_event(frc_late_event),
      .frc_in_sector(frc_in_sector),
      .frc_next_tag(frc_next_tag),
      .frc_buf_state(frc_buf_state),
      .frc_replay_pending(frc_replay_pending),
      .frc_buf_tag(frc_buf_tag),
      .frc_buf_err(frc_buf_err),
      .frc_replay_done(frc_replay_done),
      .frc_fault_kinds(frc_fault_kinds),
      .frc_span_overflow(frc_span_overflow),
      .frc_sect_retimed(frc_sect_retimed),
      .frc_sect_beats(frc_sect_beats),
      .frc_capt_lock_lost(frc_capt_lock_lost),
      .frc_capt_span_overflow(frc_capt_span_overflow),
      .frc_span_count(frc_span_count),
      .frc_rpl_retimed(frc_rpl_retimed),
      .frc_slew_beat(frc_slew_beat),
      .frc_slew_live(frc_slew_live),
      .frc_freq_seed(frc_freq_seed),
      .frc_freq_seed_valid(frc_freq_seed_valid),
      .frc_raw_valid(frc_raw_valid),
      .frc_raw_data(frc_raw_data),
      .frc_raw_beat(frc_raw_beat),
      .frc_raw_last(frc_raw_last),
      .frc_raw_live(frc_raw_live),
      .frc_pass_start(frc_pass_start),
      .frc_pass_retimed(frc_pass_retimed),
      .frc_pass_abort(frc_pass_abort),
      .frc_span_first(frc_span_first),
      .frc_span_last(frc_span_last),
      .frc_span_valid(frc_span_valid),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata)
  );

  // REPLAY INTERPOLATOR
  crb_itp u_itp (
      .clk(clk),
      .rst_n(rst_sync_n),
      .frc_raw_valid(frc_raw_valid),
      .frc_raw_data(frc_raw_data),
      .frc_raw_beat(frc_raw_beat),
      .frc_raw_last(frc_raw_last),
      .frc_raw_live(frc_raw_live),
      .frc_sect_beats(frc_sect_beats),
      .frc_pass_start(frc_pass_start),
      .frc_pass_retimed(frc_pass_retimed),
      .frc_pass_abort(frc_pass_abort),
      .frc_span_first(frc_span_first),
      .frc_span_last(frc_span_last),
      .frc_span_valid(frc_span_valid),
      .regs_alt_span(regs_alt_span),
      .frc_slew_beat(frc_slew_beat),
      .frc_slew_live(frc_slew_live),
      .tr_itp_phase(tr_itp_phase),
      .itp_raw_ready(itp_raw_ready),
      .itp_valid(itp_valid),
      .itp_sos(itp_sos),
      .itp_eos(itp_eos),
      .itp_data(itp_data),
      .itp_fullscale(itp_fullscale),
      .itp_span(itp_span)
  );

  // FRONT END
  crb_sfe u_sfe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .frc_adc_data(frc_adc_data),
      .frc_rpl_data(frc_rpl_data),
      .frc_rpl_fullscale(frc_rpl_fullscale),
      .frc_sb(frc_sb),
      .regs_fe_gain(regs_fe_gain),
      .regs_fe_offset(regs_fe_offset),
      .regs_alt_fe_gain(regs_alt_fe_gain),
      .regs_alt_fe_offset(regs_alt_fe_offset),
      .regs_fe_agc(regs_fe_agc),
      .regs_alt_fe_agc(regs_alt_fe_agc),
      .regs_fe_blw(regs_fe_blw),
      .regs_alt_fe_blw(regs_alt_fe_blw),
      .regs_adapt_start(regs_adapt_start),
      .frc_freeze(frc_freeze),
      .frc_ta_mode(frc_ta_mode),
      .fdts_err(fdts_err),
      .fdts_ideal(fdts_ideal),
      .fdts_sb(fdts_sb),
      .sfe_data(sfe_data),
      .sfe_sb(sfe_sb),
      .sfe_fullscale(sfe_fullscale),
      .sfe_envelope(sfe_envelope),
      .sfe_baseline(sfe_baseline),
      .sfe_gain(sfe_gain),
      .sfe_blw(sfe_blw)
  );

  // EQUALIZER
  crb_eq u_eq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .sfe_data(sfe_data),
      .sfe_sb(sfe_sb),
      .frc_beat_fault(frc_beat_fault),
      .regs_eq_coef(regs_eq_coef),
      .regs_eq_reload(regs_eq_reload),
      .regs_eq_target(regs_eq_target),
      .regs_eq_lms(regs_eq_lms),
      .regs_alt_eq_lms(regs_alt_eq_lms),
      .regs_eq_adapt_mask(regs_eq_adapt_mask),
      .regs_adapt_start(regs_adapt_start),
      .regs_alt_eq_adapt_mask(regs_alt_eq_adapt_mask),
      .frc_freeze(frc_freeze),
      .fdts_err(fdts_err),
      .fdts_sb(fdts_sb),
      .eq_data(eq_data),
      .eq_sb(eq_sb),
      .eq_coef(eq_coef)
  );

  // TENTATIVE DETECTOR
  crb_fdts u_fdts (
      .clk(clk),
      .rst_n(rst_sync_n),
      .eq_data(eq_data),
      .eq_sb(eq_sb),
      .regs_target(regs_eq_target),
      .regs_fdts_trit(regs_fdts_trit),
      .regs_fdts_base(regs_fdts_base),
      .regs_fdts_fb(regs_fdts_fb),
      .regs_fdts_code(regs_fdts_code),
      .regs_fdts_ctx(regs_fdts_ctx),
      .fdts_dec(fdts_dec),
      .fdts_ideal(fdts_ideal),
      .fdts_err(fdts_err),
      .fdts_eq(fdts_eq),
      .fdts_sb(fdts_sb)
  );

  // TIMING RECOVERY
  crb_tr u_tr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .frc_sb(frc_sb),
      .sfe_data(sfe_data),
      .sfe_sb(sfe_sb),
      .fdts_eq(fdts_eq),
      .fdts_ideal(fdts_ideal),
      .fdts_dec(fdts_dec),
      .fdts_sb(fdts_sb),
      .frc_freeze(frc_freeze),
      .frc_estimate_freeze(frc_estimate_freeze),
      .frc_ta_beat(frc_ta_beat),
      .regs_tr_ctrl(regs_tr_ctrl),
      .regs_tr_phase(regs_tr_phase),
      .regs_tr_freq(regs_tr_freq),
      .regs_tr_gain_acq(regs_tr_gain_acq),
      .regs_tr_gain_trk(regs_tr_gain_trk),
      .regs_tr_switch(regs_tr_switch),
      .regs_tr_zps_target(regs_tr_zps_target),
      .regs_tr_lock(regs_tr_lock),
      .regs_alt_tr_gain_acq(regs_alt_tr_gain_acq),
      .regs_alt_tr_gain_trk(regs_alt_tr_gain_trk),
      .regs_blw_on(regs_fe_blw[CRB_FE_LOOP_EN]),
      .regs_alt_blw_on(regs_alt_fe_blw[CRB_FE_LOOP_EN]),
      .regs_flt_lol(regs_flt_lol),
      .frc_rpl_retimed(frc_rpl_retimed),
      .frc_slew_beat(frc_slew_beat),
      .frc_freq_seed(frc_freq_seed),
      .frc_freq_seed_valid(frc_freq_seed_valid),
      .phase_word(phase_word),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .tr_freq(tr_freq),
      .tr_phase(tr_phase),
      .tr_slew_done(tr_slew_done),
      .tr_seed_take(tr_seed_take),
      .tr_itp_phase(tr_itp_phase)
  );

  // MAIN DETECTOR
  crb_vit #(
      .ENGINES(CRB_VIT_ENGINES)
  ) u_vit (
      .clk(clk),
      .rst_n(rst_sync_n),
      .eq_data(eq_data),
      .eq_sb(eq_sb),
      .frc_lol_erase(frc_lol_erase),
      .regs_eq_target(regs_eq_target),
      .regs_vit_mask(regs_vit_mask),
      .regs_vit_bm_shift(regs_vit_bm_shift),
      .regs_erase_guard(regs_erase_guard),
      .regs_alt_erase_guard(regs_alt_erase_guard),
      .vit_bits(vit_bits),
      .vit_erase(vit_erase),
      .vit_sb(vit_sb)
  );

  // SYNC MARK AND DECODER STREAM
  crb_sync u_sync (
      .clk(clk),
      .rst_n(rst_sync_n),
      .vit_bits(vit_bits),
      .vit_erase(vit_erase),
      .vit_sb(vit_sb),
      .frc_preempt(frc_preempt),
      .regs_sync_pattern(regs_sync_pattern),
      .regs_sync_len(regs_sync_len),
      .regs_sync_tol(regs_sync_tol),
      .regs_alt_sync_tol(regs_alt_sync_tol),
      .regs_sync_win_start(regs_sync_win_start),
      .regs_sync_win_len(regs_sync_win_len),
      .regs_sector_bytes(regs_sector_bytes),
      .dec_nrz(dec_nrz),
      .dec_erasure(dec_erasure),
      .dec_valid(dec_valid),
      .dec_first(dec_first),
      .dec_last(dec_last),
      .dec_replay(dec_replay),
      .dec_abort(dec_abort),
      .dec_tag(dec_tag),
      .sync_done(sync_done),
      .sync_found(sync_found),
      .sync_miss(sync_miss),
      .sync_short(sync_short),
      .sync_late(sync_late),
      .sync_replay(sync_replay),
      .sync_fault(sync_fault),
      .sync_abort(sync_abort),
      .sync_tag(sync_tag),
      .sync_pos(sync_pos),
      .sync_bytes(sync_bytes)
  );

  // REPLAY BUFFER RAM
  crb_ram_sp u_ram (
      .clk(clk),
      .ram_ce(ram_ce),
      .ram_we(ram_we),
      .ram_addr(ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );
endmodule
