// Fault and retry control around the sector sequencer.
module crb_frc (
    clk,
    rst_n,
    adc_data,
    read_gate,
    regs_capture_en,
    regs_auto_retry,
    regs_auto_release,
    regs_cmd_valid,
    regs_cmd_op,
    regs_cmd_tag,
    regs_commit_pending,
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
    sfe_sb,
    sfe_fullscale,
    sfe_envelope,
    sfe_baseline,
    tr_lock,
    tr_lol,
    sync_done,
    sync_miss,
    sync_replay,
    sync_tag,
    ram_rdata,
    frc_adc_data,
    frc_rpl_data,
    frc_sb,
    frc_beat_fault,
    frc_freeze,
    frc_ta_mode,
    frc_preempt,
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
    ram_ce,
    ram_we,
    ram_addr,
    ram_wdata
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam FREEZE_W = 4;
  localparam FAULT_KINDS_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] adc_data;
  input wire read_gate;
  input wire regs_capture_en;
  input wire regs_auto_retry;
  input wire regs_auto_release;
  input wire regs_cmd_valid;
  input wire [2:0] regs_cmd_op;
  input wire [CRB_TAG_W-1:0] regs_cmd_tag;
  input wire regs_commit_pending;
  input wire [15:0] regs_flt_sat;
  input wire [31:0] regs_flt_ta;
  input wire [31:0] regs_alt_flt_ta;
  input wire [31:0] regs_flt_drop;
  input wire [31:0] regs_flt_lol;
  input wire [31:0] regs_flt_mask;
  input wire [7:0] regs_flt_holdoff;
  input wire [4:0] regs_flt_autolock;
  input wire regs_flt_ta_comp;
  input wire regs_alt_flt_ta_comp;
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [7:0] sfe_fullscale;
  input wire [CRB_FE_ENV_W-1:0] sfe_envelope;
  input wire [CRB_FE_BASE_W-1:0] sfe_baseline;
  input wire tr_lock;
  input wire tr_lol;
  input wire sync_done;
  input wire sync_miss;
  input wire sync_replay;
  input wire [CRB_TAG_W-1:0] sync_tag;
  input wire [CRB_RAM_DATA_W-1:0] ram_rdata;
  output wire [CRB_ADC_BUS_W-1:0] frc_adc_data;
  output wire [CRB_ADC_BUS_W-1:0] frc_rpl_data;
  output wire [CRB_SB_W-1:0] frc_sb;
  output wire frc_beat_fault;
  output wire [FREEZE_W-1:0] frc_freeze;
  output wire frc_ta_mode;
  output wire frc_preempt;
  output wire frc_drained;
  output wire frc_replaying;
  output wire frc_late_event;
  output wire frc_in_sector;
  output wire [CRB_TAG_W-1:0] frc_next_tag;
  output wire [2:0] frc_buf_state;
  output wire frc_replay_pending;
  output wire [CRB_TAG_W-1:0] frc_buf_tag;
  output wire [CRB_BUF_ERR_W-1:0] frc_buf_err;
  output wire frc_replay_done;
  output wire [FAULT_KINDS_W-1:0] frc_fault_kinds;
  output wire ram_ce;
  output wire ram_we;
  output wire [CRB_RAM_ADDR_W-1:0] ram_addr;
  output wire [CRB_RAM_DATA_W-1:0] ram_wdata;

  // REPLAY BUFFER AND FAULTS
  // Capture, replay and fault detection are not built yet. Their outputs sit
  // at the idle values of an empty buffer with no fault, and no tag is locked.
  wire frc_buf_locked = 1'b0;
  wire [CRB_TAG_W-1:0] frc_locked_tag = {CRB_TAG_W{1'b0}};
  wire [CRB_ALT_SPAN_W-1:0] regs_alt_span = CRB_DEF_ALT_SPAN;
  wire frc_rpl_span = 1'b0;

  assign frc_rpl_data = {CRB_ADC_BUS_W{1'b0}};
  assign frc_preempt = 1'b0;
  assign frc_replaying = 1'b0;
  assign frc_buf_state = CRB_BUF_EMPTY;
  assign frc_replay_pending = 1'b0;
  assign frc_buf_tag = {CRB_TAG_W{1'b0}};
  assign frc_buf_err = {CRB_BUF_ERR_W{1'b0}};
  assign frc_replay_done = 1'b0;
  assign ram_ce = 1'b0;
  assign ram_we = 1'b0;
  assign ram_addr = {CRB_RAM_ADDR_W{1'b0}};
  assign ram_wdata = {CRB_RAM_DATA_W{1'b0}};

  wire frc_unused = &{
    1'b0,
    regs_capture_en,
    regs_auto_retry,
    regs_auto_release,
    regs_cmd_valid,
    regs_cmd_op,
    regs_cmd_tag,
    regs_commit_pending,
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
    sfe_sb,
    sfe_fullscale,
    sfe_envelope,
    sfe_baseline,
    tr_lock,
    tr_lol,
    sync_miss,
    sync_replay,
    sync_tag,
    ram_rdata
  };

  // FAULT DETECTION
  wire frc_span_overflow;
  wire frc_sect_lock_lost;
  wire frc_rec_done;
  wire [CRB_TAG_W-1:0] frc_rec_tag;
  wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_first;
  wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_last;
  wire [CRB_SPANS-1:0] frc_rec_valid;
  wire [CRB_SPANS*CRB_SPAN_KINDS_W-1:0] frc_rec_kinds;
  wire [CRB_SPAN_COUNT_W-1:0] frc_rec_count;
  wire frc_rec_overflow;

  crb_frc_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .regs_flt_sat(regs_flt_sat),
      .regs_flt_ta(regs_flt_ta),
      .regs_alt_flt_ta(regs_alt_flt_ta),
      .regs_flt_drop(regs_flt_drop),
      .regs_flt_mask(regs_flt_mask),
      .regs_flt_holdoff(regs_flt_holdoff),
      .regs_flt_ta_comp(regs_flt_ta_comp),
      .regs_alt_flt_ta_comp(regs_alt_flt_ta_comp),
      .regs_alt_span(regs_alt_span),
      .frc_sb(frc_sb),
      .frc_rpl_span(frc_rpl_span),
      .sfe_sb(sfe_sb),
      .sfe_fullscale(sfe_fullscale),
      .sfe_envelope(sfe_envelope),
      .sfe_baseline(sfe_baseline),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .sync_done(sync_done),
      .frc_beat_fault(frc_beat_fault),
      .frc_freeze(frc_freeze),
      .frc_ta_mode(frc_ta_mode),
      .frc_fault_kinds(frc_fault_kinds),
      .frc_span_overflow(frc_span_overflow),
      .frc_sect_lock_lost(frc_sect_lock_lost),
      .frc_rec_done(frc_rec_done),
      .frc_rec_tag(frc_rec_tag),
      .frc_rec_first(frc_rec_first),
      .frc_rec_last(frc_rec_last),
      .frc_rec_valid(frc_rec_valid),
      .frc_rec_kinds(frc_rec_kinds),
      .frc_rec_count(frc_rec_count),
      .frc_rec_overflow(frc_rec_overflow)
  );

  // The span record and the lock state of the sector wait for the buffer.
  wire frc_fault_unused = &{
    1'b0,
    frc_span_overflow,
    frc_sect_lock_lost,
    frc_rec_done,
    frc_rec_tag,
    frc_rec_first,
    frc_rec_last,
    frc_rec_valid,
    frc_rec_kinds,
    frc_rec_count,
    frc_rec_overflow
  };

  // SECTOR SEQUENCER
  crb_frc_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .sync_done(sync_done),
      .frc_tag_skip(frc_buf_locked),
      .frc_skip_tag(frc_locked_tag),
      .frc_adc_data(frc_adc_data),
      .frc_sb(frc_sb),
      .frc_drained(frc_drained),
      .frc_late_event(frc_late_event),
      .frc_in_sector(frc_in_sector),
      .frc_next_tag(frc_next_tag)
  );

endmodule
