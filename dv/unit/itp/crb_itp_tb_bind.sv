// Checker binding for the unit testbench, the same as in the shared bind file.
bind crb_itp crb_itp_sva #(
    .RAW_W  (CRB_ADC_BUS_W),
    .OUT_W  (CRB_RPL_BUS_W),
    .BEAT_W (CRB_BEAT_IDX_W),
    .PHASE_W(CRB_PHASE_W)
) u_crb_itp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .frc_raw_valid(frc_raw_valid),
    .frc_raw_data(frc_raw_data),
    .frc_raw_beat(frc_raw_beat),
    .frc_raw_last(frc_raw_last),
    .frc_pass_start(frc_pass_start),
    .frc_pass_abort(frc_pass_abort),
    .frc_pass_retimed(frc_pass_retimed),
    .tr_itp_phase(tr_itp_phase),
    .itp_raw_ready(itp_raw_ready),
    .itp_valid(itp_valid),
    .itp_sos(itp_sos),
    .itp_eos(itp_eos),
    .itp_data(itp_data),
    .itp_retimed(itp_retimed),
    .itp_go(itp_go),
    .itp_first(itp_first),
    .itp_last_seen(itp_last_seen),
    .itp_advance(itp_advance),
    .itp_level(itp_level),
    .itp_offset(itp_offset),
    .itp_offset_next(itp_offset_next),
    .itp_slip_up(itp_slip_up),
    .itp_slip_down(itp_slip_down)
);
