// APB4 register block with shadowed datapath settings committed between sectors.
module crb_regs (
    clk,
    rst_n,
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
    irq,
    regs_capture_en,
    regs_auto_retry,
    regs_auto_release,
    regs_cmd_valid,
    regs_cmd_op,
    regs_cmd_tag,
    regs_commit_pending,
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
    regs_fdts_trit,
    regs_fdts_base,
    regs_fdts_fb,
    regs_fdts_code,
    regs_fdts_ctx,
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
    regs_capt_tail,
    frc_drained,
    frc_replaying,
    frc_late_event,
    frc_in_sector,
    frc_next_tag,
    frc_buf_state,
    frc_replay_pending,
    frc_buf_tag,
    frc_buf_err,
    frc_replay_done,
    frc_fault_kinds,
    frc_span_overflow,
    frc_sect_retimed,
    frc_capt_lock_lost,
    frc_capt_span_overflow,
    frc_span_count,
    sync_done,
    sync_found,
    sync_miss,
    sync_short,
    sync_late,
    sync_replay,
    sync_fault,
    sync_abort,
    sync_tag,
    sync_pos,
    sync_bytes,
    sfe_sb,
    tr_lock,
    tr_freq,
    tr_phase,
    sfe_gain,
    sfe_blw,
    eq_coef
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam BYTE_W = CRB_APB_DATA_W / CRB_APB_STRB_W;
  localparam WORD_LSB = $clog2(CRB_APB_STRB_W);

  // CLOCK, RESET AND APB
  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_APB_ADDR_W-1:0] paddr;  // byte lane bits [1:0] ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CRB_APB_DATA_W-1:0] pwdata;
  input wire [CRB_APB_STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_APB_PROT_W-1:0] pprot;  // ignored by the specification
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [CRB_APB_DATA_W-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output wire irq;

  // CONTROL AND COMMANDS
  output wire regs_capture_en;
  output wire regs_auto_retry;
  output wire regs_auto_release;
  output wire regs_cmd_valid;
  output wire [CRB_CMD_OP_W-1:0] regs_cmd_op;
  output wire [CRB_TAG_W-1:0] regs_cmd_tag;
  output wire regs_commit_pending;

  // ACTIVE SETTINGS
  output wire [CRB_FE_GAIN_W-1:0] regs_fe_gain;
  output wire [CRB_FE_OFFSET_W-1:0] regs_fe_offset;
  output wire [CRB_FE_LOOP_W-1:0] regs_fe_agc;
  output wire [CRB_FE_LOOP_W-1:0] regs_fe_blw;
  output wire [CRB_FE_GAIN_W-1:0] regs_alt_fe_gain;
  output wire [CRB_FE_OFFSET_W-1:0] regs_alt_fe_offset;
  output wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_agc;
  output wire [CRB_FE_LOOP_W-1:0] regs_alt_fe_blw;
  output wire [CRB_FIR_TAPS*CRB_FIR_COEF_W-1:0] regs_eq_coef;
  output wire regs_eq_reload;
  output wire [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] regs_eq_target;
  output wire [CRB_EQ_LMS_W-1:0] regs_eq_lms;
  output wire [CRB_EQ_LMS_W-1:0] regs_alt_eq_lms;
  output wire [CRB_FIR_TAPS-1:0] regs_eq_adapt_mask;
  output wire [CRB_TR_SWITCH_W-1:0] regs_adapt_start;
  output wire [CRB_FIR_TAPS-1:0] regs_alt_eq_adapt_mask;
  output wire [CRB_FDTS_PLANES*CRB_FDTS_TRIT_W-1:0] regs_fdts_trit;
  output wire [CRB_FDTS_PLANES*CRB_FDTS_BASE_W-1:0] regs_fdts_base;
  output wire [CRB_FDTS_PLANES*CRB_FDTS_FB_TAPS*CRB_FDTS_FB_W-1:0] regs_fdts_fb;
  output wire [CRB_FDTS_TERMS*CRB_FDTS_CODE_W-1:0] regs_fdts_code;
  output wire [CRB_FDTS_TERMS*CRB_FDTS_CTX-1:0] regs_fdts_ctx;
  output wire [CRB_TR_CTRL_W-1:0] regs_tr_ctrl;
  output wire [CRB_PHASE_W-1:0] regs_tr_phase;
  output wire [CRB_FREQ_W-1:0] regs_tr_freq;
  output wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_acq;
  output wire [CRB_TR_GAIN_REG_W-1:0] regs_tr_gain_trk;
  output wire [CRB_TR_SWITCH_W-1:0] regs_tr_switch;
  output wire [CRB_PHASE_W-1:0] regs_tr_zps_target;
  output wire [CRB_TR_LOCK_W-1:0] regs_tr_lock;
  output wire [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  output wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_acq;
  output wire [CRB_TR_GAIN_REG_W-1:0] regs_alt_tr_gain_trk;
  output wire [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  output wire [CRB_VIT_MASK_W-1:0] regs_vit_mask;
  output wire [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift;
  output wire [CRB_SYNC_PAT_W-1:0] regs_sync_pattern;
  output wire [CRB_SYNC_LEN_W-1:0] regs_sync_len;
  output wire [CRB_SYNC_TOL_W-1:0] regs_sync_tol;
  output wire [CRB_SYNC_TOL_W-1:0] regs_alt_sync_tol;
  output wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_start;
  output wire [CRB_SYNC_WIN_W-1:0] regs_sync_win_len;
  output wire [CRB_SECTOR_BYTES_W-1:0] regs_sector_bytes;
  output wire [CRB_GUARD_W-1:0] regs_erase_guard;
  output wire [CRB_GUARD_W-1:0] regs_alt_erase_guard;
  output wire [CRB_FLT_SAT_W-1:0] regs_flt_sat;
  output wire [CRB_FLT_REG_W-1:0] regs_flt_ta;
  output wire [CRB_FLT_REG_W-1:0] regs_alt_flt_ta;
  output wire [CRB_FLT_REG_W-1:0] regs_flt_drop;
  output wire [CRB_FLT_REG_W-1:0] regs_flt_lol;
  output wire [CRB_FLT_REG_W-1:0] regs_flt_mask;
  output wire [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  output wire [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock;
  output wire regs_flt_ta_comp;
  output wire regs_alt_flt_ta_comp;
  output wire [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  output wire [CRB_CAPT_TAIL_W-1:0] regs_capt_tail;

  // SEQUENCER, BUFFER AND SECTOR STATUS
  input wire frc_drained;
  input wire frc_replaying;
  input wire frc_late_event;
  input wire frc_in_sector;
  input wire [CRB_TAG_W-1:0] frc_next_tag;
  input wire [CRB_BUF_STATE_W-1:0] frc_buf_state;
  input wire frc_replay_pending;
  input wire [CRB_TAG_W-1:0] frc_buf_tag;
  input wire [CRB_BUF_ERR_W-1:0] frc_buf_err;
  input wire frc_replay_done;
  input wire [CRB_FAULT_KINDS_W-1:0] frc_fault_kinds;
  input wire frc_span_overflow;
  input wire frc_sect_retimed;
  input wire frc_capt_lock_lost;
  input wire frc_capt_span_overflow;
  input wire [CRB_SPAN_COUNT_W-1:0] frc_span_count;
  input wire sync_done;
  input wire sync_found;
  input wire sync_miss;
  input wire sync_short;
  input wire sync_late;
  input wire sync_replay;
  input wire sync_fault;
  input wire sync_abort;
  input wire [CRB_TAG_W-1:0] sync_tag;
  input wire [CRB_SYNC_WIN_W-1:0] sync_pos;
  input wire [CRB_SECTOR_BYTES_W-1:0] sync_bytes;
  input wire [CRB_SB_W-1:0] sfe_sb;

  // LIVE READBACK
  input wire tr_lock;
  input wire [CRB_FREQ_W-1:0] tr_freq;
  input wire [CRB_PHASE_ACC_W-1:0] tr_phase;
  input wire [CRB_FE_GAIN_W-1:0] sfe_gain;
  input wire [CRB_FE_BASE_W-1:0] sfe_blw;
  input wire [CRB_FIR_TAPS*CRB_FIR_COEF_W-1:0] eq_coef;

  // ADDRESS STAGE
  // The word address and the group hits are registered in the setup phase, so
  // the access phase sees a decoded address. The address register loads in
  // every clock, because paddr holds from setup to the end of the access.
  wire [CRB_APB_ADDR_W-1:0] regs_dec_addr = {paddr[CRB_APB_ADDR_W-1:WORD_LSB], {WORD_LSB{1'b0}}};
  wire regs_ctrl_dec_hit;
  wire regs_set_dec_hit;
  wire regs_fdts_dec_hit;
  wire regs_dec_hit = regs_ctrl_dec_hit | regs_set_dec_hit | regs_fdts_dec_hit;
  reg [CRB_APB_ADDR_W-1:WORD_LSB] regs_word;
  reg regs_word_valid;  // regs_word holds the address of the transfer in progress
  reg regs_ctrl_sel;
  reg regs_set_sel;
  reg regs_fdts_sel;
  wire [CRB_APB_ADDR_W-1:0] regs_addr = {regs_word, {WORD_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_word <= {(CRB_APB_ADDR_W - WORD_LSB) {1'b0}};
      regs_word_valid <= 1'b0;
      regs_ctrl_sel <= 1'b0;
      regs_set_sel <= 1'b0;
      regs_fdts_sel <= 1'b0;
    end else begin
      regs_word <= paddr[CRB_APB_ADDR_W-1:WORD_LSB];
      regs_word_valid <= psel;
      regs_ctrl_sel <= regs_ctrl_dec_hit;
      regs_set_sel <= regs_set_dec_hit;
      regs_fdts_sel <= regs_fdts_dec_hit;
    end
  end

  // HANDSHAKE
  // A write completes in its first access clock and a read in its second.
  // A transfer whose setup phase fell in reset waits for its address stage.
  wire regs_ready_next = psel && !pready && (penable ? regs_word_valid : pwrite);
  wire regs_read_next = regs_ready_next && !pwrite && regs_dec_hit;
  wire [CRB_APB_DATA_W-1:0] regs_ctrl_rdata;
  wire [CRB_APB_DATA_W-1:0] regs_set_rdata;
  wire [CRB_APB_DATA_W-1:0] regs_fdts_rdata;
  wire [CRB_APB_DATA_W-1:0] regs_rdata =
      ({CRB_APB_DATA_W{regs_ctrl_sel}} & regs_ctrl_rdata) |
      ({CRB_APB_DATA_W{regs_set_sel}} & regs_set_rdata) |
      ({CRB_APB_DATA_W{regs_fdts_sel}} & regs_fdts_rdata);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= {CRB_APB_DATA_W{1'b0}};
    end else begin
      pready  <= regs_ready_next;
      pslverr <= regs_ready_next && !regs_dec_hit;
      prdata  <= regs_read_next ? regs_rdata : {CRB_APB_DATA_W{1'b0}};
    end
  end

  // WRITE DATA
  wire regs_wr_fire = psel && penable && pwrite && pready && !pslverr;
  wire regs_ctrl_wr_fire = regs_wr_fire && regs_ctrl_sel;
  wire regs_set_wr_fire = regs_wr_fire && regs_set_sel;
  wire regs_fdts_wr_fire = regs_wr_fire && regs_fdts_sel;
  reg [CRB_APB_DATA_W-1:0] regs_wr_mask;
  integer byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < CRB_APB_STRB_W; byte_index = byte_index + 1) begin
      regs_wr_mask[byte_index*BYTE_W+:BYTE_W] = {BYTE_W{pstrb[byte_index]}};
    end
  end

  wire [CRB_APB_DATA_W-1:0] regs_wr_bits = pwdata & regs_wr_mask;
  wire [CRB_APB_DATA_W-1:0] regs_wr_keep = ~regs_wr_mask;

  // The read mux already selects the addressed register, so one merge of the
  // strobed bytes into its value serves every shadow register.
  wire [CRB_APB_DATA_W-1:0] regs_wr_word = (regs_rdata & regs_wr_keep) | regs_wr_bits;
  wire regs_commit_apply;

  // SECTOR LOCK STATE
  wire regs_sect_locked;

  crb_regs_lock u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .sfe_sb(sfe_sb),
      .tr_lock(tr_lock),
      .sync_done(sync_done),
      .regs_sect_locked(regs_sect_locked)
  );

  // CONTROL AND STATUS
  crb_regs_ctrl u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dec_addr         (regs_dec_addr),
      .regs_addr             (regs_addr),
      .regs_wr_fire          (regs_ctrl_wr_fire),
      .regs_wr_bits          (regs_wr_bits),
      .regs_wr_keep          (regs_wr_keep),
      .regs_wr_strb          (pstrb),
      .regs_ctrl_hit         (regs_ctrl_dec_hit),
      .regs_ctrl_rdata       (regs_ctrl_rdata),
      .regs_commit_apply     (regs_commit_apply),
      .regs_commit_pending   (regs_commit_pending),
      .regs_capture_en       (regs_capture_en),
      .regs_auto_retry       (regs_auto_retry),
      .regs_auto_release     (regs_auto_release),
      .regs_cmd_valid        (regs_cmd_valid),
      .regs_cmd_op           (regs_cmd_op),
      .regs_cmd_tag          (regs_cmd_tag),
      .irq                   (irq),
      .frc_drained           (frc_drained),
      .frc_replaying         (frc_replaying),
      .frc_late_event        (frc_late_event),
      .frc_in_sector         (frc_in_sector),
      .frc_next_tag          (frc_next_tag),
      .frc_buf_state         (frc_buf_state),
      .frc_replay_pending    (frc_replay_pending),
      .frc_buf_tag           (frc_buf_tag),
      .frc_buf_err           (frc_buf_err),
      .frc_replay_done       (frc_replay_done),
      .frc_fault_kinds       (frc_fault_kinds),
      .frc_span_overflow     (frc_span_overflow),
      .frc_sect_retimed      (frc_sect_retimed),
      .frc_capt_lock_lost    (frc_capt_lock_lost),
      .frc_capt_span_overflow(frc_capt_span_overflow),
      .frc_span_count        (frc_span_count),
      .sync_done             (sync_done),
      .sync_found            (sync_found),
      .sync_miss             (sync_miss),
      .sync_short            (sync_short),
      .sync_late             (sync_late),
      .sync_replay           (sync_replay),
      .sync_fault            (sync_fault),
      .sync_abort            (sync_abort),
      .sync_tag              (sync_tag),
      .sync_pos              (sync_pos),
      .sync_bytes            (sync_bytes),
      .regs_sect_locked      (regs_sect_locked),
      .tr_freq               (tr_freq),
      .tr_phase              (tr_phase),
      .sfe_gain              (sfe_gain),
      .sfe_blw               (sfe_blw),
      .eq_coef               (eq_coef)
  );

  // SCALAR SETTINGS
  crb_regs_set u_set (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs_dec_addr         (regs_dec_addr),
      .regs_addr             (regs_addr),
      .regs_wr_fire          (regs_set_wr_fire),
      .regs_wr_word          (regs_wr_word),
      .regs_commit_apply     (regs_commit_apply),
      .regs_set_hit          (regs_set_dec_hit),
      .regs_set_rdata        (regs_set_rdata),
      .regs_fe_gain          (regs_fe_gain),
      .regs_fe_offset        (regs_fe_offset),
      .regs_fe_agc           (regs_fe_agc),
      .regs_fe_blw           (regs_fe_blw),
      .regs_alt_fe_gain      (regs_alt_fe_gain),
      .regs_alt_fe_offset    (regs_alt_fe_offset),
      .regs_alt_fe_agc       (regs_alt_fe_agc),
      .regs_alt_fe_blw       (regs_alt_fe_blw),
      .regs_eq_coef          (regs_eq_coef),
      .regs_eq_reload        (regs_eq_reload),
      .regs_eq_target        (regs_eq_target),
      .regs_eq_lms           (regs_eq_lms),
      .regs_alt_eq_lms       (regs_alt_eq_lms),
      .regs_eq_adapt_mask    (regs_eq_adapt_mask),
      .regs_adapt_start      (regs_adapt_start),
      .regs_alt_eq_adapt_mask(regs_alt_eq_adapt_mask),
      .regs_tr_ctrl          (regs_tr_ctrl),
      .regs_tr_phase         (regs_tr_phase),
      .regs_tr_freq          (regs_tr_freq),
      .regs_tr_gain_acq      (regs_tr_gain_acq),
      .regs_tr_gain_trk      (regs_tr_gain_trk),
      .regs_tr_switch        (regs_tr_switch),
      .regs_tr_zps_target    (regs_tr_zps_target),
      .regs_tr_lock          (regs_tr_lock),
      .regs_alt_tr_mode      (regs_alt_tr_mode),
      .regs_alt_tr_gain_acq  (regs_alt_tr_gain_acq),
      .regs_alt_tr_gain_trk  (regs_alt_tr_gain_trk),
      .regs_alt_span         (regs_alt_span),
      .regs_vit_mask         (regs_vit_mask),
      .regs_vit_bm_shift     (regs_vit_bm_shift),
      .regs_sync_pattern     (regs_sync_pattern),
      .regs_sync_len         (regs_sync_len),
      .regs_sync_tol         (regs_sync_tol),
      .regs_alt_sync_tol     (regs_alt_sync_tol),
      .regs_sync_win_start   (regs_sync_win_start),
      .regs_sync_win_len     (regs_sync_win_len),
      .regs_sector_bytes     (regs_sector_bytes),
      .regs_erase_guard      (regs_erase_guard),
      .regs_alt_erase_guard  (regs_alt_erase_guard),
      .regs_flt_sat          (regs_flt_sat),
      .regs_flt_ta           (regs_flt_ta),
      .regs_alt_flt_ta       (regs_alt_flt_ta),
      .regs_flt_drop         (regs_flt_drop),
      .regs_flt_lol          (regs_flt_lol),
      .regs_flt_mask         (regs_flt_mask),
      .regs_flt_holdoff      (regs_flt_holdoff),
      .regs_flt_autolock     (regs_flt_autolock),
      .regs_flt_ta_comp      (regs_flt_ta_comp),
      .regs_alt_flt_ta_comp  (regs_alt_flt_ta_comp),
      .regs_flt_span_merge   (regs_flt_span_merge),
      .regs_capt_tail        (regs_capt_tail)
  );

  // DETECTOR TABLES
  crb_regs_fdts u_fdts (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_dec_addr    (regs_dec_addr),
      .regs_addr        (regs_addr),
      .regs_wr_fire     (regs_fdts_wr_fire),
      .regs_wr_word     (regs_wr_word),
      .regs_commit_apply(regs_commit_apply),
      .regs_fdts_hit    (regs_fdts_dec_hit),
      .regs_fdts_rdata  (regs_fdts_rdata),
      .regs_fdts_trit   (regs_fdts_trit),
      .regs_fdts_base   (regs_fdts_base),
      .regs_fdts_fb     (regs_fdts_fb),
      .regs_fdts_code   (regs_fdts_code),
      .regs_fdts_ctx    (regs_fdts_ctx)
  );

endmodule
