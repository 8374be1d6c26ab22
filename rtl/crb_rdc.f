+incdir+rtl/include
rtl/crb_reset_sync.v
rtl/crb_ram_sp.v
rtl/sim/crb_ram_bank.v
rtl/crb_regs.v
rtl/crb_regs_ctrl.v
rtl/crb_regs_fdts.v
rtl/crb_regs_lock.v
rtl/crb_regs_set.v
rtl/crb_frc.v
rtl/crb_frc_fault.v
rtl/crb_frc_fault_span.v
rtl/crb_frc_seq.v
rtl/crb_frc_buf.v
rtl/crb_frc_buf_capt.v
rtl/crb_frc_buf_seed.v
rtl/crb_frc_buf_tail.v
rtl/crb_frc_buf_read.v
rtl/crb_sfe.v
rtl/crb_eq.v
rtl/crb_eq_lms.v
rtl/crb_fdts.v
rtl/crb_fdts_chain.v
rtl/crb_fdts_ctx_offset.v
rtl/crb_fdts_lane.v
rtl/crb_tr.v
rtl/crb_tr_cordic.v
rtl/crb_tr_det.v
rtl/crb_tr_drift.v
rtl/crb_tr_lock.v
rtl/crb_tr_slew.v
rtl/crb_itp.v
rtl/crb_vit.v
rtl/crb_vit_acs.v
rtl/crb_vit_bm.v
rtl/crb_vit_engine.v
rtl/crb_vit_erase.v
rtl/crb_sync.v
rtl/crb_sync_search.v
rtl/crb_rdc.v
