// STREAM BOUNDARIES
bind crb_rdc crb_stream_sva u_stream_frc_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .stream_sb(frc_sb)
);

bind crb_rdc crb_stream_sva u_stream_sfe_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .stream_sb(sfe_sb)
);

bind crb_rdc crb_stream_sva u_stream_eq_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .stream_sb(eq_sb)
);

bind crb_rdc crb_stream_sva u_stream_fdts_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .stream_sb(fdts_sb)
);

bind crb_rdc crb_stream_sva u_stream_vit_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .stream_sb(vit_sb)
);

// SEQUENCER AND REPLAY BUFFER
bind crb_frc crb_frc_sva u_crb_frc_sva (
    .clk(clk),
    .rst_n(rst_n),
    .adc_data(adc_data),
    .read_gate(read_gate),
    .regs_capture_en(regs_capture_en),
    .regs_capt_tail(regs_capt_tail),
    .regs_auto_retry(regs_auto_retry),
    .regs_cmd_valid(regs_cmd_valid),
    .regs_cmd_op(regs_cmd_op),
    .regs_cmd_tag(regs_cmd_tag),
    .regs_flt_autolock(regs_flt_autolock),
    .regs_alt_tr_mode(regs_alt_tr_mode),
    .tr_lock(tr_lock),
    .tr_lol(tr_lol),
    .tr_slew_done(tr_slew_done),
    .tr_phase_word(tr_phase_word),
    .tr_seed_take(tr_seed_take),
    .tr_freq(tr_freq),
    .sync_done(sync_done),
    .sync_miss(sync_miss),
    .sync_replay(sync_replay),
    .sync_tag(sync_tag),
    .sync_abort(sync_abort),
    .flt_kinds(flt_kinds),
    .dec_last(dec_last),
    .dec_replay(dec_replay),
    .dec_abort(dec_abort),
    .itp_raw_ready(itp_raw_ready),
    .itp_valid(itp_valid),
    .frc_adc_data(frc_adc_data),
    .frc_sb(frc_sb),
    .sfe_sb(sfe_sb),
    .frc_rpl_data(frc_rpl_data),
    .frc_rpl_fullscale(frc_rpl_fullscale),
    .flt_active(u_fault.frc_flt_active),
    .flt_span(u_fault.frc_flt_span),
    .frc_drained(frc_drained),
    .frc_late_event(frc_late_event),
    .frc_in_sector(frc_in_sector),
    .frc_next_tag(frc_next_tag),
    .frc_start(u_seq.frc_start),
    .frc_flight_cnt(u_seq.frc_flight_cnt),
    .frc_preempt(frc_preempt),
    .frc_replaying(frc_replaying),
    .frc_tag_skip(frc_tag_skip),
    .frc_buf_state(frc_buf_state),
    .frc_replay_pending(frc_replay_pending),
    .frc_buf_tag(frc_buf_tag),
    .frc_buf_err(frc_buf_err),
    .frc_replay_done(frc_replay_done),
    .frc_raw_valid(frc_raw_valid),
    .frc_raw_data(frc_raw_data),
    .frc_raw_beat(frc_raw_beat),
    .frc_raw_last(frc_raw_last),
    .frc_pass_start(frc_pass_start),
    .frc_pass_abort(frc_pass_abort),
    .frc_pass_retimed(frc_pass_retimed),
    .frc_rpl_retimed(frc_rpl_retimed),
    .frc_capt_lock_lost(frc_capt_lock_lost),
    .frc_slew_beat(frc_slew_beat),
    .frc_slew_live(frc_slew_live),
    .frc_raw_live(frc_raw_live),
    .frc_freq_seed(frc_freq_seed),
    .frc_freq_seed_valid(frc_freq_seed_valid),
    .rpl_beat(rpl_beat),
    .rpl_sos(rpl_sos),
    .capt_beat(u_buf.capt_beat),
    .capt_first(u_buf.cap_start_now),
    .capt_kill(u_buf.cap_stop),
    .capt_kill_write(u_buf.cap_stop_write),
    .capt_write(capt_write),
    .frc_sect_beats(frc_sect_beats),
    .capt_we(capt_we),
    .read_re(read_re),
    .held_take(u_buf.cap_end)
);

// FAULT DETECTION
bind crb_frc_fault crb_frc_fault_sva u_crb_frc_fault_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_flt_mask(regs_flt_mask),
    .regs_flt_holdoff(regs_flt_holdoff),
    .regs_flt_span_merge(regs_flt_span_merge),
    .regs_span_freeze(regs_alt_span[CRB_ALT_SPAN_FREEZE_LSB+:CRB_FREEZE_W]),
    .regs_settings({
      regs_flt_sat, regs_flt_ta, regs_alt_flt_ta, regs_flt_drop, regs_flt_mask, regs_flt_holdoff,
      regs_flt_span_merge, regs_flt_ta_comp, regs_alt_flt_ta_comp, regs_alt_span
    }),
    .frc_cfg_settings({
      frc_cfg_sat_q, frc_cfg_ta_q, frc_cfg_alt_ta_q, frc_cfg_drop_q, frc_cfg_mask_q, frc_cfg_holdoff_q,
      frc_cfg_merge_q, frc_cfg_ta_comp_q, frc_cfg_alt_ta_comp_q, frc_cfg_alt_span_q
    }),
    .frc_sb(frc_sb),
    .sfe_sb(sfe_sb),
    .sfe_fullscale(sfe_fullscale),
    .frc_flt_sb_s1(frc_flt_sb_s1),
    .frc_flt_sb_s2(frc_flt_sb_s2),
    .frc_flt_full_s1(frc_flt_full_s1),
    .sync_done(sync_done),
    .tr_lol(tr_lol),
    .tr_lock(tr_lock),
    .frc_flt_active(frc_flt_active),
    .frc_flt_span(frc_flt_span),
    .frc_ta_q(frc_ta_q),
    .frc_lol_close(frc_lol_close),
    .frc_beat_fault(frc_beat_fault),
    .frc_lol_erase(frc_lol_erase),
    .frc_freeze(frc_freeze),
    .frc_ta_mode(frc_ta_mode),
    .frc_rec_done(frc_rec_done),
    .frc_rec_first(frc_rec_first),
    .frc_rec_last(frc_rec_last),
    .frc_rec_valid(frc_rec_valid),
    .frc_rec_count(frc_rec_count)
);

// SYNC AND DECODER STREAM
bind crb_sync crb_sync_sva u_crb_sync_sva (
    .clk(clk),
    .rst_n(rst_n),
    .vit_sb(vit_sb),
    .frc_preempt(frc_preempt),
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
    .sync_replay(sync_replay),
    .sync_abort(sync_abort),
    .sync_tag(sync_tag),
    .sync_bytes(sync_bytes)
);

// FRONT END
bind crb_sfe crb_sfe_sva u_crb_sfe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .frc_adc_data(frc_adc_data),
    .frc_rpl_data(frc_rpl_data),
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
    .sfe_gain(sfe_gain),
    .sfe_blw(sfe_blw),
    .sfe_gain_acc_q(sfe_gain_acc_q),
    .sfe_blw_acc_q(sfe_blw_acc_q)
);

// EQUALIZER
bind crb_eq crb_eq_sva u_crb_eq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .sfe_data(sfe_data),
    .sfe_sb(sfe_sb),
    .frc_beat_fault(frc_beat_fault),
    .regs_eq_coef(regs_eq_coef),
    .regs_eq_reload(regs_eq_reload),
    .regs_eq_lms(regs_eq_lms),
    .regs_alt_eq_lms(regs_alt_eq_lms),
    .regs_eq_adapt_mask(regs_eq_adapt_mask),
    .regs_alt_eq_adapt_mask(regs_alt_eq_adapt_mask),
    .regs_adapt_start(regs_adapt_start),
    .frc_freeze(frc_freeze),
    .fdts_err(fdts_err),
    .fdts_sb(fdts_sb),
    .eq_sb(eq_sb),
    .eq_coef(eq_coef),
    .eq_acc_q(u_lms.eq_acc_q)
);

// TENTATIVE DETECTOR
bind crb_fdts crb_fdts_sva #(
    .LANES(LANES),
    .EQ_W (CRB_EQ_W),
    .ERR_W(CRB_ERR_W),
    .SB_W (CRB_SB_W)
) u_crb_fdts_sva (
    .clk(clk),
    .rst_n(rst_n),
    .eq_data(eq_data),
    .eq_sb(eq_sb),
    .fdts_dec(fdts_dec),
    .fdts_ideal(fdts_ideal),
    .fdts_err(fdts_err),
    .fdts_eq(fdts_eq),
    .fdts_sb(fdts_sb)
);

// TIMING RECOVERY
bind crb_tr crb_tr_sva u_crb_tr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .phase_word(phase_word),
    .tr_itp_phase(tr_itp_phase),
    .tr_freq(tr_freq),
    .tr_lock(tr_lock),
    .tr_lol(tr_lol),
    .tr_lock_mag(tr_lock_mag),
    .tr_trk_use(tr_trk_use),
    .tr_coast(tr_loop_en & tr_frozen),
    .regs_tr_lock(regs_tr_lock),
    .tr_lol_threshold(regs_flt_lol[CRB_TR_MAG_W-1:0]),
    .tr_lol_limit(regs_flt_lol[CRB_FLT_LOL_LIMIT_LSB+:CRB_FLT_LOL_LIMIT_W]),
    .regs_blw_on(regs_blw_on),
    .regs_alt_blw_on(regs_alt_blw_on),
    .tr_slew_done(tr_slew_done),
    .tr_seed_take(tr_seed_take),
    .tr_loop_en(tr_loop_en),
    .tr_live_hold(tr_live_hold),
    .tr_sos(tr_sos),
    .tr_post_run_q(tr_post_run_q),
    .tr_replay_q(tr_replay_q),
    .tr_retimed_q(tr_retimed_q),
    .tr_retimed_pass_q(tr_retimed_pass_q),
    .tr_int_s1(tr_int_s1),
    .tr_err_sample(tr_err_sample),
    .tr_beat(tr_beat),
    .tr_eos(tr_eos),
    .tr_beat_index(tr_beat_index),
    .frc_slew_beat(frc_slew_beat),
    .frc_estimate_freeze(frc_estimate_freeze),
    .frc_ta_beat(frc_ta_beat),
    .regs_tr_switch(regs_tr_switch),
    .drift_pending(drift_pending),
    .tr_retimed_start(tr_retimed_start),
    .frc_freq_seed_valid(frc_freq_seed_valid),
    .tr_zps_en(tr_zps_en),
    .tr_first_angle(tr_first_result),
    .tr_move_result(tr_move_result),
    .tr_phase(tr_phase),
    .tr_live_move(tr_live_move),
    .regs_tr_freq(regs_tr_freq),
    .fdts_eq(fdts_eq),
    .fdts_ideal(fdts_ideal),
    .fdts_sb(fdts_sb)
);

bind crb_rdc crb_tr_drift_sva u_crb_tr_drift_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .drift_pending(u_tr.u_drift.drift_pending),
    .drift_switch_beats(u_tr.u_drift.drift_switch_beats),
    .drift_long_last_q(u_tr.u_drift.drift_long_last_q),
    .drift_last_q(u_tr.u_drift.drift_last_q),
    .drift_measure(u_tr.u_drift.drift_measure),
    .drift_phase_change(u_tr.u_drift.drift_phase_change),
    .drift_clamped(u_tr.u_drift.drift_clamped),
    .drift_lead(u_tr.u_drift.drift_lead),
    .sfe_sb(sfe_sb),
    .sfe_envelope(sfe_envelope),
    .flt_active(u_frc.u_fault.frc_flt_active),
    .flt_span(u_frc.u_fault.frc_flt_span),
    .regs_flt_mask(regs_flt_mask),
    .regs_flt_holdoff(regs_flt_holdoff),
    .drop_threshold(regs_flt_drop[CRB_FE_ENV_W-1:0]),
    .regs_span_freeze(regs_alt_span[CRB_ALT_SPAN_FREEZE_LSB+:CRB_FREEZE_W]),
    .frc_freeze(frc_freeze),
    .frc_estimate_freeze(frc_estimate_freeze),
    .pair_measured(u_tr.tr_meas_pair_s1),
    .pair_free(u_tr.tr_pair_free)
);

// MAIN DETECTOR
// The Viterbi checkers bind themselves in crb_vit_sva.sv, which the unit
// testbench also reads.

// REGISTERS
`define CRB_REGS_ACTIVE_SET \
  {regs_fe_gain, regs_fe_offset, regs_fe_agc, regs_fe_blw, regs_alt_fe_gain, \
   regs_alt_fe_offset, regs_alt_fe_agc, regs_alt_fe_blw, regs_eq_coef, regs_eq_target, \
   regs_eq_lms, regs_alt_eq_lms, regs_eq_adapt_mask, regs_alt_eq_adapt_mask, regs_adapt_start, \
   regs_fdts_trit, regs_fdts_base, regs_fdts_fb, regs_fdts_code, regs_fdts_ctx, \
   regs_tr_ctrl, regs_tr_phase, regs_tr_freq, regs_tr_gain_acq, regs_tr_gain_trk, \
   regs_tr_switch, regs_tr_zps_target, regs_vit_mask, regs_vit_bm_shift, \
   regs_sync_pattern, regs_sync_len, regs_sync_tol, regs_alt_sync_tol, \
   regs_sync_win_start, regs_sync_win_len, regs_sector_bytes, regs_erase_guard, \
   regs_alt_erase_guard, regs_flt_sat, regs_flt_ta, regs_alt_flt_ta, regs_flt_drop, \
   regs_flt_lol, regs_flt_mask, regs_flt_holdoff, regs_flt_autolock, regs_flt_ta_comp, \
   regs_alt_flt_ta_comp, regs_tr_lock, regs_alt_tr_mode, regs_alt_tr_gain_acq, \
   regs_alt_tr_gain_trk, regs_alt_span}

bind crb_regs crb_regs_sva #(
    .ACTIVE_W($bits(`CRB_REGS_ACTIVE_SET))
) u_crb_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .regs_cmd_valid(regs_cmd_valid),
    .regs_commit_pending(regs_commit_pending),
    .regs_eq_reload(regs_eq_reload),
    .regs_alt_tr_mode(regs_alt_tr_mode),
    .frc_drained(frc_drained),
    .frc_replaying(frc_replaying),
    .regs_active(`CRB_REGS_ACTIVE_SET)
);

`undef CRB_REGS_ACTIVE_SET

// SECTOR LOCK STATE
bind crb_regs_lock crb_regs_lock_sva #(
    .DEPTH(QUEUE_DEPTH)
) u_crb_regs_lock_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs_lock_take_q(regs_lock_take_q),
    .sync_done(sync_done),
    .tr_lock(tr_lock),
    .regs_sect_locked(regs_sect_locked)
);

// RESET SYNCHRONIZER
bind crb_rdc crb_reset_sva u_crb_reset_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rst_sync_n(rst_sync_n)
);

// REPLAY PHASE OF A HELD PASS
bind crb_rdc crb_held_pass_sva u_crb_held_pass_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .frc_sb(frc_sb),
    .frc_rpl_retimed(frc_rpl_retimed),
    .tr_itp_phase(tr_itp_phase)
);

// SPAN RECORD OWNERSHIP
bind crb_frc_buf crb_frc_span_sva u_crb_frc_span_sva (
    .clk(clk),
    .rst_n(rst_n),
    .capt_first(cap_start_now),
    .seq_tag(seq_tag),
    .flt_rec_done(flt_rec_done),
    .flt_rec_tag(flt_rec_tag),
    .flt_rec_first(flt_rec_first),
    .flt_rec_last(flt_rec_last),
    .flt_rec_valid(flt_rec_valid),
    .held_valid(held_valid),
    .held_decided(held_decided),
    .held_overwrite(held_overwrite),
    .held_tag(held_tag),
    .decide_now(decide_now),
    .cap_overflow(cap_overflow),
    .cap_active(cap_active),
    .cap_done(cap_done),
    .cap_discard(cap_discard),
    .frc_span_first(frc_span_first),
    .frc_span_last(frc_span_last),
    .frc_span_valid(frc_span_valid)
);

// LOOP FREEZES AT THEIR OWN STAGES
bind crb_rdc crb_loop_freeze_sva u_crb_loop_freeze_sva (
    .clk(clk),
    .rst_n(rst_sync_n),
    .frc_sb(frc_sb),
    .sfe_sb(sfe_sb),
    .fdts_sb(fdts_sb),
    .flt_active(u_frc.u_fault.frc_flt_active),
    .flt_span(u_frc.u_fault.frc_flt_span),
    .regs_flt_mask(regs_flt_mask),
    .regs_flt_holdoff(regs_flt_holdoff),
    .regs_span_freeze(regs_alt_span[CRB_ALT_SPAN_FREEZE_LSB+:CRB_FREEZE_W]),
    .regs_fe_agc(regs_fe_agc),
    .regs_alt_fe_agc(regs_alt_fe_agc),
    .regs_fe_blw(regs_fe_blw),
    .regs_alt_fe_blw(regs_alt_fe_blw),
    .regs_eq_lms(regs_eq_lms),
    .regs_alt_eq_lms(regs_alt_eq_lms),
    .regs_adapt_start(regs_adapt_start),
    .regs_tr_ctrl(regs_tr_ctrl),
    .regs_tr_switch(regs_tr_switch),
    .tr_slew_done(tr_slew_done),
    .frc_ta_mode(frc_ta_mode),
    .gain_update(u_sfe.sfe_agc_upd_s2),
    .blw_update(u_sfe.sfe_blw_upd_s2),
    .gain_acc(u_sfe.sfe_gain_acc_q),
    .blw_acc(u_sfe.sfe_blw_acc_q),
    .lms_update(u_eq.u_lms.eq_apply),
    .lms_acc(u_eq.u_lms.eq_acc_q),
    .tr_err_sample(u_tr.tr_err_sample),
    .tr_prop(u_tr.tr_prop_s1),
    .tr_int(u_tr.tr_int_s1)
);
