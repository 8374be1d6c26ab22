// Fault and retry control around the sector sequencer and the replay buffer.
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
    regs_flt_mask,
    regs_flt_holdoff,
    regs_flt_autolock,
    regs_flt_ta_comp,
    regs_alt_flt_ta_comp,
    regs_flt_span_merge,
    regs_capt_tail,
    regs_alt_tr_mode,
    regs_alt_span,
    sfe_sb,
    sfe_fullscale,
    sfe_envelope,
    sfe_baseline,
    tr_lock,
    tr_lol,
    tr_slew_done,
    tr_phase_word,
    tr_seed_take,
    tr_freq,
    sync_done,
    sync_miss,
    sync_replay,
    sync_tag,
    sync_abort,
    dec_last,
    dec_replay,
    dec_abort,
    itp_raw_ready,
    itp_valid,
    itp_sos,
    itp_eos,
    itp_data,
    itp_fullscale,
    itp_span,
    ram_rdata,
    frc_adc_data,
    frc_rpl_data,
    frc_rpl_fullscale,
    frc_sb,
    frc_beat_fault,
    frc_lol_erase,
    frc_freeze,
    frc_estimate_freeze,
    frc_ta_beat,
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
    frc_span_overflow,
    frc_sect_retimed,
    frc_sect_beats,
    frc_capt_lock_lost,
    frc_capt_span_overflow,
    frc_span_count,
    frc_rpl_retimed,
    frc_slew_beat,
    frc_slew_live,
    frc_freq_seed,
    frc_freq_seed_valid,
    frc_raw_valid,
    frc_raw_data,
    frc_raw_beat,
    frc_raw_last,
    frc_raw_live,
    frc_pass_start,
    frc_pass_retimed,
    frc_pass_abort,
    frc_span_first,
    frc_span_last,
    frc_span_valid,
    ram_ce,
    ram_we,
    ram_addr,
    ram_wdata
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam SPAN_BUS_W = CRB_SPANS * CRB_BEAT_IDX_W;

  input wire clk;
  input wire rst_n;
  input wire [CRB_ADC_BUS_W-1:0] adc_data;
  input wire read_gate;
  input wire regs_capture_en;
  input wire regs_auto_retry;
  input wire regs_auto_release;
  input wire regs_cmd_valid;
  input wire [CRB_CMD_OP_W-1:0] regs_cmd_op;
  input wire [CRB_TAG_W-1:0] regs_cmd_tag;
  input wire regs_commit_pending;
  input wire [CRB_FLT_SAT_W-1:0] regs_flt_sat;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_ta;
  input wire [CRB_FLT_REG_W-1:0] regs_alt_flt_ta;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_drop;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_mask;
  input wire [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  input wire [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock;
  input wire regs_flt_ta_comp;
  input wire regs_alt_flt_ta_comp;
  input wire [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  input wire [CRB_CAPT_TAIL_W-1:0] regs_capt_tail;
  input wire [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  input wire [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [CRB_LANES-1:0] sfe_fullscale;
  input wire [CRB_FE_ENV_W-1:0] sfe_envelope;
  input wire [CRB_FE_BASE_W-1:0] sfe_baseline;
  input wire tr_lock;
  input wire tr_lol;
  input wire tr_slew_done;
  input wire [CRB_PHASE_W-1:0] tr_phase_word;
  input wire tr_seed_take;
  input wire [CRB_FREQ_W-1:0] tr_freq;
  input wire sync_done;
  input wire sync_miss;
  input wire sync_replay;
  input wire [CRB_TAG_W-1:0] sync_tag;
  input wire sync_abort;
  input wire dec_last;
  input wire dec_replay;
  input wire dec_abort;
  input wire itp_raw_ready;
  input wire itp_valid;
  input wire itp_sos;
  input wire itp_eos;
  input wire [CRB_RPL_BUS_W-1:0] itp_data;
  input wire [CRB_LANES-1:0] itp_fullscale;
  input wire itp_span;
  input wire [CRB_RAM_DATA_W-1:0] ram_rdata;
  output wire [CRB_ADC_BUS_W-1:0] frc_adc_data;
  output reg [CRB_RPL_BUS_W-1:0] frc_rpl_data;
  output reg [CRB_LANES-1:0] frc_rpl_fullscale;
  output wire [CRB_SB_W-1:0] frc_sb;
  output wire frc_beat_fault;
  output wire frc_lol_erase;
  output wire [CRB_FREEZE_W-1:0] frc_freeze;
  output wire frc_estimate_freeze;
  output wire frc_ta_beat;
  output wire frc_ta_mode;
  output wire frc_preempt;
  output wire frc_drained;
  output wire frc_replaying;
  output wire frc_late_event;
  output wire frc_in_sector;
  output wire [CRB_TAG_W-1:0] frc_next_tag;
  output wire [CRB_BUF_STATE_W-1:0] frc_buf_state;
  output wire frc_replay_pending;
  output wire [CRB_TAG_W-1:0] frc_buf_tag;
  output wire [CRB_BUF_ERR_W-1:0] frc_buf_err;
  output wire frc_replay_done;
  output wire [CRB_FAULT_KINDS_W-1:0] frc_fault_kinds;
  output wire frc_span_overflow;
  output wire frc_sect_retimed;
  output wire [CRB_BEAT_IDX_W-1:0] frc_sect_beats;
  output wire frc_capt_lock_lost;
  output wire frc_capt_span_overflow;
  output wire [CRB_SPAN_COUNT_W-1:0] frc_span_count;
  output reg frc_rpl_retimed;
  output wire [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  output wire [CRB_LIVE_PHASE_W-1:0] frc_slew_live;
  output wire [CRB_FREQ_W-1:0] frc_freq_seed;
  output wire frc_freq_seed_valid;
  output wire frc_raw_valid;
  output wire [CRB_ADC_BUS_W-1:0] frc_raw_data;
  output wire [CRB_BEAT_IDX_W-1:0] frc_raw_beat;
  output wire frc_raw_last;
  output wire [CRB_LIVE_PHASE_W-1:0] frc_raw_live;
  output wire frc_pass_start;
  output wire frc_pass_retimed;
  output wire frc_pass_abort;
  output wire [SPAN_BUS_W-1:0] frc_span_first;
  output wire [SPAN_BUS_W-1:0] frc_span_last;
  output wire [CRB_SPANS-1:0] frc_span_valid;
  output wire ram_ce;
  output wire ram_we;
  output wire [CRB_RAM_ADDR_W-1:0] ram_addr;
  output wire [CRB_RAM_DATA_W-1:0] ram_wdata;

  // SEQUENCER AND BUFFER WIRES
  wire frc_tag_skip;
  wire [CRB_TAG_W-1:0] frc_skip_tag;
  wire frc_gap_met;
  wire rpl_beat;
  wire rpl_eos;
  wire rpl_busy;
  wire rpl_blank;
  wire [CRB_TAG_W-1:0] rpl_tag;
  wire rpl_sos;
  wire capt_write;
  wire capt_first;
  wire capt_last;
  wire [2:0] capt_slot;
  wire [CRB_RAM_ADDR_W-1:0] capt_start_addr;
  wire capt_kill;
  wire capt_slew;
  wire capt_open_word;
  wire [CRB_RAM_ADDR_W-1:0] capt_open_addr;
  wire capt_we;
  wire [CRB_RAM_ADDR_W-1:0] capt_addr;
  wire read_start;
  wire read_stop;
  wire [CRB_RAM_ADDR_W-1:0] read_start_addr;
  wire [2:0] read_start_slot;
  wire [CRB_BEAT_IDX_W-1:0] read_beats;
  wire read_re;
  wire [CRB_RAM_ADDR_W-1:0] read_addr;

  // FAULT DETECTION
  // Record of a live sector, valid with sync_done, and the span flag of the
  // replay beat on frc_sb.
  wire [CRB_FAULT_KINDS_W-1:0] flt_kinds;
  wire flt_lock_lost;
  wire flt_rec_done;
  wire [CRB_TAG_W-1:0] flt_rec_tag;
  wire [SPAN_BUS_W-1:0] flt_rec_first;
  wire [SPAN_BUS_W-1:0] flt_rec_last;
  wire [CRB_SPANS-1:0] flt_rec_valid;
  wire flt_span_overflow;
  reg rpl_span_q;
  reg rpl_blank_q;

  wire [CRB_SPANS*CRB_SPAN_KINDS_W-1:0] flt_rec_kinds;
  wire [CRB_SPAN_COUNT_W-1:0] flt_rec_count;
  wire flt_rec_overflow;

  crb_frc_fault u_fault (
      .clk(clk),
      .rst_n(rst_n),
      .regs_flt_sat(regs_flt_sat),
      .regs_flt_ta(regs_flt_ta),
      .regs_alt_flt_ta(regs_alt_flt_ta),
      .regs_flt_drop(regs_flt_drop),
      .regs_flt_mask(regs_flt_mask),
      .regs_flt_holdoff(regs_flt_holdoff),
      .regs_flt_span_merge(regs_flt_span_merge),
      .regs_flt_ta_comp(regs_flt_ta_comp),
      .regs_alt_flt_ta_comp(regs_alt_flt_ta_comp),
      .regs_alt_span(regs_alt_span),
      .frc_sb(frc_sb),
      .frc_rpl_span(rpl_span_q),
      .frc_rpl_blank(rpl_blank_q),
      .frc_adc_data(frc_adc_data),
      .frc_rpl_fullscale(frc_rpl_fullscale),
      .sfe_sb(sfe_sb),
      .sfe_fullscale(sfe_fullscale),
      .sfe_envelope(sfe_envelope),
      .sfe_baseline(sfe_baseline),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .sync_done(sync_done),
      .frc_beat_fault(frc_beat_fault),
      .frc_lol_erase(frc_lol_erase),
      .frc_freeze(frc_freeze),
      .frc_estimate_freeze(frc_estimate_freeze),
      .frc_ta_beat(frc_ta_beat),
      .frc_ta_mode(frc_ta_mode),
      .frc_fault_kinds(flt_kinds),
      .frc_span_overflow(flt_span_overflow),
      .frc_sect_lock_lost(flt_lock_lost),
      .frc_rec_done(flt_rec_done),
      .frc_rec_tag(flt_rec_tag),
      .frc_rec_first(flt_rec_first),
      .frc_rec_last(flt_rec_last),
      .frc_rec_valid(flt_rec_valid),
      .frc_rec_kinds(flt_rec_kinds),
      .frc_rec_count(flt_rec_count),
      .frc_rec_overflow(flt_rec_overflow)
  );

  // Kinds, count and overflow of the spans reach the buffer by other paths.
  wire flt_unused = &{1'b0, flt_rec_kinds, flt_rec_count, flt_rec_overflow};

  assign frc_fault_kinds   = flt_kinds;
  assign frc_span_overflow = flt_span_overflow;

  // SECTOR SEQUENCER
  crb_frc_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .sync_done(sync_done),
      .frc_tag_skip(frc_tag_skip),
      .frc_skip_tag(frc_skip_tag),
      .rpl_beat(rpl_beat),
      .rpl_sos(rpl_sos),
      .rpl_eos(rpl_eos),
      .rpl_busy(rpl_busy),
      .rpl_tag(rpl_tag),
      .frc_adc_data(frc_adc_data),
      .frc_sb(frc_sb),
      .frc_drained(frc_drained),
      .frc_late_event(frc_late_event),
      .frc_in_sector(frc_in_sector),
      .frc_next_tag(frc_next_tag),
      .frc_gap_met(frc_gap_met)
  );

  // LIVE PHASE
  // The word is unwrapped from its step in each clock, which never exceeds
  // 16, and delayed so that the count in a clock belongs to the word that
  // sampled the beat then on frc_sb.
  localparam LIVE_LINE_W = CRB_LIVE_PHASE_DELAY * CRB_PHASE_W;

  reg [LIVE_LINE_W-1:0] live_word_line;  // newest word in the low bits
  reg [CRB_LIVE_PHASE_W-1:0] live_phase_q;

  wire [CRB_PHASE_W-1:0] live_word_new = live_word_line[LIVE_LINE_W-CRB_PHASE_W-1-:CRB_PHASE_W];
  wire [CRB_PHASE_W-1:0] live_word_old = live_word_line[LIVE_LINE_W-1-:CRB_PHASE_W];
  wire [CRB_PHASE_W-1:0] live_step = live_word_new - live_word_old;
  wire [CRB_LIVE_PHASE_W-1:0] live_step_ext = {
    {(CRB_LIVE_PHASE_W - CRB_PHASE_W) {live_step[CRB_PHASE_W-1]}}, live_step
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_word_line <= {LIVE_LINE_W{1'b0}};
      live_phase_q   <= {CRB_LIVE_PHASE_W{1'b0}};
    end else begin
      live_word_line <= {live_word_line[LIVE_LINE_W-CRB_PHASE_W-1:0], tr_phase_word};
      live_phase_q   <= live_phase_q + live_step_ext;
    end
  end

  // BUFFER CONTROLLER
  // The live beat on frc_sb is the one captured.
  wire seq_beat = frc_sb[CRB_SB_VALID] && !frc_sb[CRB_SB_REPLAY];

  crb_frc_buf #(
      .BUF_WORDS(CRB_RAM_WORDS),
      .ADDR_W(CRB_RAM_ADDR_W),
      .IDX_W(CRB_BEAT_IDX_W),
      .LIVE_W(CRB_LIVE_PHASE_W),
      .FREQ_W(CRB_FREQ_W),
      .TAIL_W(CRB_CAPT_TAIL_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .regs_capture_en(regs_capture_en),
      .regs_auto_retry(regs_auto_retry),
      .regs_auto_release(regs_auto_release),
      .regs_cmd_valid(regs_cmd_valid),
      .regs_cmd_op(regs_cmd_op),
      .regs_cmd_tag(regs_cmd_tag),
      .regs_commit_pending(regs_commit_pending),
      .regs_flt_autolock(regs_flt_autolock),
      .regs_alt_tr_mode(regs_alt_tr_mode),
      .regs_capt_tail(regs_capt_tail),
      .read_gate(read_gate),
      .seq_beat(seq_beat),
      .seq_first(frc_sb[CRB_SB_SOS]),
      .seq_last(frc_sb[CRB_SB_EOS]),
      .seq_tag(frc_sb[CRB_SB_TAG_LSB+:CRB_TAG_W]),
      .seq_live(live_phase_q),
      .seq_drained(frc_drained),
      .seq_gap_met(frc_gap_met),
      .sync_done(sync_done),
      .sync_miss(sync_miss),
      .sync_replay(sync_replay),
      .sync_tag(sync_tag),
      .sync_abort(sync_abort),
      .flt_kinds(flt_kinds),
      .flt_lock_lost(flt_lock_lost),
      .flt_rec_done(flt_rec_done),
      .flt_rec_tag(flt_rec_tag),
      .flt_rec_first(flt_rec_first),
      .flt_rec_last(flt_rec_last),
      .flt_rec_valid(flt_rec_valid),
      .flt_span_overflow(flt_span_overflow),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .sfe_first(sfe_sb[CRB_SB_VALID] && sfe_sb[CRB_SB_SOS]),
      .tr_slew_done(tr_slew_done),
      .tr_seed_take(tr_seed_take),
      .tr_freq(tr_freq),
      .itp_valid(itp_valid),
      .itp_sos(itp_sos),
      .itp_eos(itp_eos),
      .dec_pass_last(dec_last && dec_replay && !dec_abort),
      .capt_open_word(capt_open_word),
      .capt_open_addr(capt_open_addr),
      .capt_slot(capt_slot),
      .capt_write(capt_write),
      .capt_first(capt_first),
      .capt_last(capt_last),
      .capt_start_addr(capt_start_addr),
      .capt_kill(capt_kill),
      .capt_slew(capt_slew),
      .read_start(read_start),
      .read_stop(read_stop),
      .read_start_addr(read_start_addr),
      .read_start_slot(read_start_slot),
      .read_beats(read_beats),
      .rpl_beat(rpl_beat),
      .rpl_sos(rpl_sos),
      .rpl_eos(rpl_eos),
      .rpl_busy(rpl_busy),
      .rpl_blank(rpl_blank),
      .rpl_tag(rpl_tag),
      .frc_pass_start(frc_pass_start),
      .frc_pass_retimed(frc_pass_retimed),
      .frc_pass_abort(frc_pass_abort),
      .frc_preempt(frc_preempt),
      .frc_replaying(frc_replaying),
      .frc_tag_skip(frc_tag_skip),
      .frc_skip_tag(frc_skip_tag),
      .frc_buf_state(frc_buf_state),
      .frc_replay_pending(frc_replay_pending),
      .frc_buf_tag(frc_buf_tag),
      .frc_buf_err(frc_buf_err),
      .frc_replay_done(frc_replay_done),
      .frc_sect_retimed(frc_sect_retimed),
      .frc_sect_beats(frc_sect_beats),
      .frc_slew_beat(frc_slew_beat),
      .frc_slew_live(frc_slew_live),
      .frc_freq_seed(frc_freq_seed),
      .frc_freq_seed_valid(frc_freq_seed_valid),
      .frc_span_first(frc_span_first),
      .frc_span_last(frc_span_last),
      .frc_span_valid(frc_span_valid),
      .frc_capt_lock_lost(frc_capt_lock_lost),
      .frc_capt_span_overflow(frc_capt_span_overflow),
      .frc_span_count(frc_span_count)
  );

  // CAPTURE PACKER
  crb_frc_buf_capt #(
      .BEAT_W(CRB_ADC_BUS_W),
      .WORD_W(CRB_RAM_DATA_W),
      .ADDR_W(CRB_RAM_ADDR_W),
      .LIVE_W(CRB_LIVE_PHASE_W)
  ) u_capt (
      .clk(clk),
      .rst_n(rst_n),
      .capt_beat(capt_write),
      .capt_first(capt_first),
      .capt_last(capt_last),
      .capt_data(frc_adc_data),
      .capt_live(live_phase_q),
      .capt_slew(capt_slew),
      .capt_start_addr(capt_start_addr),
      .capt_kill(capt_kill),
      .capt_open_word(capt_open_word),
      .capt_open_addr(capt_open_addr),
      .capt_slot_now(capt_slot),
      .capt_we(capt_we),
      .capt_addr(capt_addr),
      .capt_wdata(ram_wdata)
  );

  // REPLAY READER
  crb_frc_buf_read #(
      .BEAT_W(CRB_ADC_BUS_W),
      .WORD_W(CRB_RAM_DATA_W),
      .ADDR_W(CRB_RAM_ADDR_W),
      .IDX_W (CRB_BEAT_IDX_W),
      .LIVE_W(CRB_LIVE_PHASE_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .read_start(read_start),
      .read_stop(read_stop),
      .read_start_addr(read_start_addr),
      .read_start_slot(read_start_slot),
      .read_beats(read_beats),
      .ram_rdata(ram_rdata),
      .itp_raw_ready(itp_raw_ready),
      .read_re(read_re),
      .read_addr(read_addr),
      .frc_raw_valid(frc_raw_valid),
      .frc_raw_data(frc_raw_data),
      .frc_raw_beat(frc_raw_beat),
      .frc_raw_last(frc_raw_last),
      .frc_raw_live(frc_raw_live)
  );

  // RAM PORT
  // Capture and replay never overlap. A capture needs an unlocked buffer, a
  // pass needs a locked one, and a pass waits until no tail is written.
  // The address follows the read request, which leaves registers, so that
  // the discard of a capture reaches only the enable and the write strobe.
  assign ram_ce   = capt_we || read_re;
  assign ram_we   = capt_we;
  assign ram_addr = read_re ? read_addr : capt_addr;

  // REPLAY BEAT INTO THE FRONT END
  // The close of a pass cut before its first beat has no interpolator beat
  // behind it, so it carries zero codes.
  always @(posedge clk) begin
    if (rpl_blank) begin
      frc_rpl_data <= {CRB_RPL_BUS_W{1'b0}};
      frc_rpl_fullscale <= {CRB_LANES{1'b0}};
    end else if (rpl_beat) begin
      frc_rpl_data <= itp_data;
      frc_rpl_fullscale <= itp_fullscale;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_rpl_retimed <= 1'b0;
      rpl_span_q <= 1'b0;
      rpl_blank_q <= 1'b0;
    end else begin
      frc_rpl_retimed <= rpl_beat && frc_pass_retimed;
      rpl_span_q <= rpl_beat && !rpl_blank && itp_span;
      rpl_blank_q <= rpl_blank;
    end
  end

endmodule
