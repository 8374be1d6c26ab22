// Proof harness: the replay controller neither loses nor duplicates a sector.
module crb_frc_replay_proof #(
    parameter int BUF_WORDS = 2,
    parameter int ADDR_W = 1,
    parameter int IDX_W = 4,
    parameter int BEAT_W = 3,
    parameter int LIVE_W = 2,
    parameter int FREQ_W = 2,
    parameter int FLIGHT = 3,  // sectors between the front end and the framing stage
    parameter int ITP_STALLS = 2,  // clocks a pass's interpolator may hold off raw beats
    parameter int ITP_TAIL = 3,  // clocks from its last raw beat to its last beat
    parameter int POST = 4,  // clocks from a sector's end at the front end to its status
    parameter int CAPT_TAIL_W = 2,  // capture tail setting, held at 0
    parameter int PART = 0  // 0 all, 1 request and data, 2 progress lemmas, 3 pass bound
) (
    input logic clk,
    input logic rst_n,
    input logic read_gate,
    input logic [BEAT_W-1:0] adc_low,
    input logic [LIVE_W-1:0] live_in,  // live phase of the beat entering the front end
    input logic capture_en,
    input logic auto_retry,
    input logic auto_release,
    input logic cmd_valid,
    input logic [2:0] cmd_op,
    input logic [1:0] cmd_tag_low,
    input logic commit_pending,
    input logic [4:0] flt_autolock,
    input logic [1:0] alt_tr_mode,
    input logic sync_fire,
    input logic sync_miss,
    input logic [3:0] flt_kinds,
    input logic frame_done,  // the framing stage delivers the pass's last data beat
    input logic tr_lock,
    input logic tr_lol,
    input logic sfe_first,  // a sector's first beat leaves the front end
    input logic tr_slew_done,
    input logic tr_seed_take,
    input logic [FREQ_W-1:0] tr_freq,
    input logic itp_ready,
    input logic itp_end,
    input logic [IDX_W-1:0] track
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam int WORD_W = CRB_RAM_BEATS_PER_WORD * BEAT_W + LIVE_W;
  localparam int SLEW_DELAY = 5;
  localparam int BUF_BEATS = BUF_WORDS * CRB_RAM_BEATS_PER_WORD;
  localparam int FLIGHT_W = $clog2(FLIGHT + 1);

  // RESET AND TRACKED BEAT
  // The proof starts in reset. The tracked beat index is an arbitrary
  // constant, so the data check holds for every captured beat.
  logic init = 1'b1;
  logic [IDX_W-1:0] track_q;

  always_ff @(posedge clk) begin
    init <= 1'b0;
    track_q <= track;
  end

  always_comb begin
    if (init) assume (!rst_n);
    else assume (rst_n);
    if (!init) assume (track == track_q);
    assume (track < BUF_BEATS);
  end

  // Tags are drawn from the four nearest to the counter, so that commands hit
  // the held and the capturing sector often.
  logic [CRB_TAG_W-1:0] cmd_tag;
  logic [CRB_TAG_W-1:0] next_tag;
  assign cmd_tag = next_tag - CRB_TAG_W'(3) + CRB_TAG_W'(cmd_tag_low);

  // DESIGN UNDER PROOF
  // The capture tail is off, so every capture writes only its sector's
  // beats and starts in slot 0 of its first word.
  logic [CRB_ADC_BUS_W-1:0] adc_data;
  logic [CRB_ADC_BUS_W-1:0] fe_data;
  logic [CRB_SB_W-1:0] fe_sb;
  logic drained, late_event, in_sector, gap_met;
  logic tag_skip;
  logic [CRB_TAG_W-1:0] skip_tag;
  logic rpl_beat, rpl_sos, rpl_eos, rpl_busy, rpl_blank;
  logic [CRB_TAG_W-1:0] rpl_tag;
  logic itp_valid, itp_sos, itp_eos;
  logic sync_done, sync_replay, sync_abort;
  logic dec_pass_last;
  logic [CRB_TAG_W-1:0] sync_tag;

  assign adc_data = CRB_ADC_BUS_W'(adc_low);

  crb_frc_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .sync_done(sync_done),
      .frc_tag_skip(tag_skip),
      .frc_skip_tag(skip_tag),
      .rpl_beat(rpl_beat),
      .rpl_sos(rpl_sos),
      .rpl_eos(rpl_eos),
      .rpl_busy(rpl_busy),
      .rpl_tag(rpl_tag),
      .frc_adc_data(fe_data),
      .frc_sb(fe_sb),
      .frc_drained(drained),
      .frc_late_event(late_event),
      .frc_in_sector(in_sector),
      .frc_next_tag(next_tag),
      .frc_gap_met(gap_met)
  );

  logic fe_valid, fe_sos, fe_eos, fe_replay;
  assign fe_valid  = fe_sb[CRB_SB_VALID];
  assign fe_sos    = fe_valid && fe_sb[CRB_SB_SOS];
  assign fe_eos    = fe_valid && fe_sb[CRB_SB_EOS];
  assign fe_replay = fe_sb[CRB_SB_REPLAY];

  logic capt_open_word, capt_beat, capt_write, capt_first, capt_last, capt_kill, capt_slew, capt_we;
  logic [2:0] capt_slot, read_start_slot;
  logic [IDX_W-1:0] sect_beats;

  assign capt_beat = u_buf.capt_beat;
  logic [ADDR_W-1:0] capt_open_addr, capt_start_addr, capt_addr;
  logic [WORD_W-1:0] capt_wdata;
  logic read_start, read_stop, read_re;
  logic [ADDR_W-1:0] read_start_addr, read_addr;
  logic [IDX_W-1:0] read_beats;
  logic pass_start, pass_retimed, pass_abort, preempt, replaying;
  logic [CRB_BUF_STATE_W-1:0] buf_state;
  logic replay_pending, replay_done, sect_retimed;
  logic [CRB_TAG_W-1:0] buf_tag;
  logic [CRB_BUF_ERR_W-1:0] buf_err;
  logic [IDX_W-1:0] slew_beat;
  logic [LIVE_W-1:0] slew_live;
  logic [FREQ_W-1:0] freq_seed;
  logic freq_seed_valid;
  logic [CRB_SPANS*CRB_BEAT_IDX_W-1:0] span_first, span_last;
  logic [CRB_SPANS-1:0] span_valid;
  logic capt_lock_lost, capt_span_overflow;
  logic [CRB_SPAN_COUNT_W-1:0] span_count;

  crb_frc_buf #(
      .BUF_WORDS(BUF_WORDS),
      .ADDR_W(ADDR_W),
      .IDX_W(IDX_W),
      .LIVE_W(LIVE_W),
      .FREQ_W(FREQ_W),
      .TAIL_W(CAPT_TAIL_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .regs_capture_en(capture_en),
      .regs_auto_retry(auto_retry),
      .regs_auto_release(auto_release),
      .regs_cmd_valid(cmd_valid),
      .regs_cmd_op(cmd_op),
      .regs_cmd_tag(cmd_tag),
      .regs_commit_pending(commit_pending),
      .regs_flt_autolock(flt_autolock),
      .regs_alt_tr_mode(alt_tr_mode),
      .regs_capt_tail('0),
      .read_gate(read_gate),
      .seq_beat(fe_valid && !fe_replay),
      .seq_first(fe_sb[CRB_SB_SOS]),
      .seq_last(fe_sb[CRB_SB_EOS]),
      .seq_tag(fe_sb[CRB_SB_TAG_LSB+:CRB_TAG_W]),
      .seq_live(live_in),
      .seq_drained(drained),
      .seq_gap_met(gap_met),
      .sync_done(sync_done),
      .sync_miss(sync_miss),
      .sync_replay(sync_replay),
      .sync_tag(sync_tag),
      .sync_abort(sync_abort),
      .flt_kinds(flt_kinds),
      .flt_lock_lost(1'b0),
      .flt_rec_done(1'b0),
      .flt_rec_tag({CRB_TAG_W{1'b0}}),
      .flt_rec_first({(CRB_SPANS * CRB_BEAT_IDX_W) {1'b0}}),
      .flt_rec_last({(CRB_SPANS * CRB_BEAT_IDX_W) {1'b0}}),
      .flt_rec_valid({CRB_SPANS{1'b0}}),
      .flt_span_overflow(1'b0),
      .tr_lock(tr_lock),
      .tr_lol(tr_lol),
      .sfe_first(sfe_first),
      .tr_slew_done(tr_slew_done),
      .tr_seed_take(tr_seed_take),
      .tr_freq(tr_freq),
      .itp_valid(itp_valid),
      .itp_sos(itp_sos),
      .itp_eos(itp_eos),
      .dec_pass_last(dec_pass_last),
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
      .frc_pass_start(pass_start),
      .frc_pass_retimed(pass_retimed),
      .frc_pass_abort(pass_abort),
      .frc_preempt(preempt),
      .frc_replaying(replaying),
      .frc_tag_skip(tag_skip),
      .frc_skip_tag(skip_tag),
      .frc_buf_state(buf_state),
      .frc_replay_pending(replay_pending),
      .frc_buf_tag(buf_tag),
      .frc_buf_err(buf_err),
      .frc_replay_done(replay_done),
      .frc_sect_retimed(sect_retimed),
      .frc_sect_beats(sect_beats),
      .frc_slew_beat(slew_beat),
      .frc_slew_live(slew_live),
      .frc_freq_seed(freq_seed),
      .frc_freq_seed_valid(freq_seed_valid),
      .frc_span_first(span_first),
      .frc_span_last(span_last),
      .frc_span_valid(span_valid),
      .frc_capt_lock_lost(capt_lock_lost),
      .frc_capt_span_overflow(capt_span_overflow),
      .frc_span_count(span_count)
  );

  crb_frc_buf_capt #(
      .BEAT_W(BEAT_W),
      .WORD_W(WORD_W),
      .ADDR_W(ADDR_W),
      .LIVE_W(LIVE_W)
  ) u_capt (
      .clk(clk),
      .rst_n(rst_n),
      .capt_beat(capt_write),
      .capt_first(capt_first),
      .capt_last(capt_last),
      .capt_data(fe_data[BEAT_W-1:0]),
      .capt_live(live_in),
      .capt_slew(capt_slew),
      .capt_start_addr(capt_start_addr),
      .capt_kill(capt_kill),
      .capt_open_word(capt_open_word),
      .capt_open_addr(capt_open_addr),
      .capt_slot_now(capt_slot),
      .capt_we(capt_we),
      .capt_addr(capt_addr),
      .capt_wdata(capt_wdata)
  );

  logic raw_valid, raw_last, raw_ready;
  logic [BEAT_W-1:0] raw_data;
  logic [LIVE_W-1:0] raw_live;
  logic [IDX_W-1:0] raw_beat;
  logic [WORD_W-1:0] ram_rdata;

  crb_frc_buf_read #(
      .BEAT_W(BEAT_W),
      .WORD_W(WORD_W),
      .ADDR_W(ADDR_W),
      .IDX_W(IDX_W),
      .LIVE_W(LIVE_W)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .read_start(read_start),
      .read_stop(read_stop),
      .read_start_addr(read_start_addr),
      .read_start_slot(read_start_slot),
      .read_beats(read_beats),
      .ram_rdata(ram_rdata),
      .itp_raw_ready(raw_ready),
      .read_re(read_re),
      .read_addr(read_addr),
      .frc_raw_valid(raw_valid),
      .frc_raw_data(raw_data),
      .frc_raw_beat(raw_beat),
      .frc_raw_last(raw_last),
      .frc_raw_live(raw_live)
  );

  // RAM
  logic [WORD_W-1:0] ram_mem[BUF_WORDS];

  always_ff @(posedge clk) begin
    if (capt_we) ram_mem[capt_addr] <= capt_wdata;
    else if (read_re) ram_rdata <= ram_mem[read_addr];
  end

  // FRAMING STAGE
  // Sectors that entered the front end wait here, in order, and the
  // environment posts the oldest ended one at a time of its choosing. The
  // last data beat of a replay pass leaves framing when the environment
  // chooses, unless the pass was pre-empted first, and a pre-empted pass is
  // aborted unless its last data beat had left.
  logic fl_complete[FLIGHT];
  logic fl_replay[FLIGHT];
  logic [CRB_TAG_W-1:0] fl_tag[FLIGHT];
  logic fl_ended[FLIGHT];
  logic fl_preempted[FLIGHT];
  logic [FLIGHT_W-1:0] fl_count;
  logic [FLIGHT_W-1:0] fl_tail;

  assign fl_tail = fl_count - FLIGHT_W'(1);
  assign sync_done = sync_fire && (fl_count != '0) && fl_ended[0];
  assign sync_replay = fl_replay[0];
  assign sync_tag = fl_tag[0];
  assign sync_abort = fl_replay[0] && fl_preempted[0] && !fl_complete[0];
  assign dec_pass_last = frame_done && (fl_count != '0) && fl_replay[fl_tail] &&
      !fl_preempted[fl_tail] && !fl_complete[fl_tail];

  always_comb begin
    assume (!(fe_sos && (fl_count == FLIGHT_W'(FLIGHT)) && !sync_done));
  end

  // For the pass bound the oldest sector posts its status at the latest POST
  // clocks after its end entered the front end. An age counts from 1 in the
  // clock after. The request and data properties (PART 1) leave the time
  // free.
  localparam int AGE_W = $clog2(POST + 1);

  logic [AGE_W-1:0] fl_age[FLIGHT];
  logic [AGE_W-1:0] fl_age_next[FLIGHT];

  always_comb begin
    for (int slot = 0; slot < FLIGHT; slot++) begin
      fl_age_next[slot] = (fl_age[slot] != '0 && fl_age[slot] != AGE_W'(POST)) ?
          fl_age[slot] + 1'b1 : fl_age[slot];
    end
    if (PART != 1 && (fl_count != '0) && fl_ended[0] && (fl_age[0] == AGE_W'(POST)))
      assume (sync_fire);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_count <= '0;
      for (int slot = 0; slot < FLIGHT; slot++) begin
        fl_replay[slot] <= 1'b0;
        fl_tag[slot] <= '0;
        fl_ended[slot] <= 1'b0;
        fl_preempted[slot] <= 1'b0;
        fl_complete[slot] <= 1'b0;
        fl_age[slot] <= '0;
      end
    end else begin
      logic [FLIGHT_W-1:0] count;
      count = fl_count;
      for (int slot = 0; slot < FLIGHT; slot++) fl_age[slot] <= fl_age_next[slot];
      if (sync_done) begin
        for (int slot = 0; slot < FLIGHT - 1; slot++) begin
          fl_replay[slot] <= fl_replay[slot+1];
          fl_tag[slot] <= fl_tag[slot+1];
          fl_ended[slot] <= fl_ended[slot+1];
          fl_preempted[slot] <= fl_preempted[slot+1];
          fl_complete[slot] <= fl_complete[slot+1];
          fl_age[slot] <= fl_age_next[slot+1];
        end
        count = count - FLIGHT_W'(1);
      end
      if (fe_sos) begin
        fl_replay[count] <= fe_replay;
        fl_tag[count] <= fe_sb[CRB_SB_TAG_LSB+:CRB_TAG_W];
        fl_ended[count] <= fe_eos;
        fl_preempted[count] <= preempt;
        fl_complete[count] <= 1'b0;
        fl_age[count] <= AGE_W'(fe_eos);
        count = count + FLIGHT_W'(1);
      end else if (count != '0) begin
        if (fe_eos) begin
          fl_ended[count-FLIGHT_W'(1)] <= 1'b1;
          fl_age[count-FLIGHT_W'(1)] <= AGE_W'(1);
        end
        if (preempt) fl_preempted[count-FLIGHT_W'(1)] <= 1'b1;
        if (dec_pass_last) fl_complete[count-FLIGHT_W'(1)] <= 1'b1;
      end
      fl_count <= count;
    end
  end

  // INTERPOLATOR
  // Takes raw beats when it is ready, starts its output the clock after the
  // first raw beat, keeps it contiguous, and ends it at a time of its
  // choosing once it has taken the last raw beat.
  logic itp_pass, itp_on, itp_first, itp_got_last;
  logic raw_take;

  assign raw_ready = itp_ready && itp_pass;
  assign raw_take = raw_valid && raw_ready;
  assign itp_valid = itp_on;
  assign itp_sos = itp_on && itp_first;
  assign itp_eos = itp_on && itp_got_last && itp_end;

  // For the pass bound it holds off raw beats in at most ITP_STALLS clocks of
  // a pass, and its last beat comes at the latest ITP_TAIL clocks after its
  // last raw beat.
  localparam int STALL_W = $clog2(ITP_STALLS + 1);
  localparam int TAIL_W = $clog2(ITP_TAIL + 1);

  logic [STALL_W-1:0] itp_stalls;
  logic [TAIL_W-1:0] itp_tail;

  always_comb begin
    if (PART != 1 && itp_pass && !itp_got_last && (itp_stalls == STALL_W'(ITP_STALLS)))
      assume (itp_ready);
    if (PART != 1 && itp_pass && itp_got_last && (itp_tail == TAIL_W'(ITP_TAIL))) assume (itp_end);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_stalls <= '0;
      itp_tail <= '0;
    end else if (pass_start || pass_abort) begin
      itp_stalls <= '0;
      itp_tail <= '0;
    end else begin
      if (itp_pass && !itp_got_last && !itp_ready) itp_stalls <= itp_stalls + 1'b1;
      if (raw_take && raw_last) itp_tail <= TAIL_W'(1);
      else if (itp_got_last && itp_tail != TAIL_W'(ITP_TAIL)) itp_tail <= itp_tail + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_pass <= 1'b0;
      itp_on <= 1'b0;
      itp_first <= 1'b0;
      itp_got_last <= 1'b0;
    end else if (pass_start || pass_abort) begin
      itp_pass <= pass_start;
      itp_on <= 1'b0;
      itp_first <= 1'b0;
      itp_got_last <= 1'b0;
    end else begin
      if (raw_take && !itp_on && !itp_first) begin
        itp_on <= 1'b1;
        itp_first <= 1'b1;
      end else if (itp_on) begin
        itp_first <= 1'b0;
      end
      if (raw_take && raw_last) itp_got_last <= 1'b1;
      if (itp_eos) begin
        itp_on <= 1'b0;
        itp_pass <= 1'b0;
      end
    end
  end

  // SHADOW OF THE CAPTURES
  // The last completed capture, its length, tag and tracked beat, built from
  // the live beats the controller chose to capture.
  logic [IDX_W:0] cap_len;
  logic [BEAT_W-1:0] cap_track_data;
  logic cap_track_seen;
  logic [CRB_TAG_W-1:0] cap_tag;
  logic held_valid;
  logic [IDX_W:0] held_len;
  logic [BEAT_W-1:0] held_track_data;
  logic held_track_seen;
  logic [CRB_TAG_W-1:0] held_tag;
  logic [IDX_W:0] cap_index;
  logic capt_tail;  // the clock after a capture's last beat, which writes its last word
  logic held_take;  // a completed capture becomes the held sector
  logic take_tail;

  // A capture that ends before the held sector's status is posted waits and
  // is taken or dropped later, so the shadow follows the controller's take.
  assign held_take = u_buf.cap_end;

  // The tracked beat's word keeps the live phase of its slot 2 beat, of its
  // last beat when the capture ends before that slot, or of the slew beat
  // when that lies in slot 3 or 4.
  localparam int SLOTS = CRB_RAM_BEATS_PER_WORD;

  logic [IDX_W-1:0] track_first;
  logic [LIVE_W-1:0] cap_word_live[SLOTS];
  logic [LIVE_W-1:0] held_word_live[SLOTS];
  logic [IDX_W-1:0] held_slew;  // slew beat of the held capture
  logic [IDX_W:0] held_kept;
  logic [LIVE_W-1:0] held_track_live;

  assign track_first = (track / SLOTS) * SLOTS;
  assign held_kept = (held_slew > track_first + 2 && held_slew < track_first + SLOTS) ?
      (IDX_W + 1)'(held_slew - track_first) : ((IDX_W + 1)'(track_first) + 2 < held_len) ? 2 :
      held_len - 1'b1 - (IDX_W + 1)'(track_first);
  assign held_track_live = held_word_live[held_kept[2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capt_tail <= 1'b0;
      take_tail <= 1'b0;
    end else begin
      capt_tail <= capt_beat && fe_eos;
      take_tail <= held_take;
    end
  end

  assign cap_index = capt_first ? '0 : cap_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_len <= '0;
      cap_track_seen <= 1'b0;
      cap_track_data <= '0;
      cap_tag <= '0;
      held_valid <= 1'b0;
      held_len <= '0;
      held_track_data <= '0;
      held_track_seen <= 1'b0;
      held_tag <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        cap_word_live[slot]  <= '0;
        held_word_live[slot] <= '0;
      end
    end else begin
      if (capt_beat) begin
        cap_len <= cap_index + 1'b1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (cap_index == (IDX_W + 1)'(track_first) + slot) cap_word_live[slot] <= live_in;
        end
        if (capt_first) begin
          cap_tag <= fe_sb[CRB_SB_TAG_LSB+:CRB_TAG_W];
          cap_track_seen <= 1'b0;
        end
        if (cap_index == (IDX_W + 1)'(track)) begin
          cap_track_seen <= 1'b1;
          cap_track_data <= fe_data[BEAT_W-1:0];
        end
      end
      if (held_take) begin
        held_valid <= 1'b1;
        held_len <= (capt_beat && fe_eos) ? cap_index + 1'b1 : cap_len;
        held_tag <= (capt_beat && capt_first) ? fe_sb[CRB_SB_TAG_LSB+:CRB_TAG_W] : cap_tag;
        held_track_seen <= (capt_beat && cap_index == (IDX_W + 1)'(track)) ||
            (cap_track_seen && !(capt_beat && capt_first));
        held_track_data <= (capt_beat && cap_index == (IDX_W + 1)'(track)) ? fe_data[BEAT_W-1:0] :
            cap_track_data;
        for (int slot = 0; slot < SLOTS; slot++) begin
          held_word_live[slot] <= (capt_beat && cap_index == (IDX_W + 1)'(track_first) + slot) ?
              live_in : cap_word_live[slot];
        end
      end
    end
  end

  // SHADOW OF THE REQUEST AND THE PASS
  logic req;  // an accepted REPLAY or auto-retry has not ended
  logic pending_q, auto_q;
  logic pass_open;  // from the pass start to its stream end
  logic pass_started;  // its first beat entered the front end
  logic pass_preempted;
  logic pass_framed;  // the pass's last data beat has left framing
  logic [IDX_W:0] pass_read;  // raw beats taken in this pass
  logic [LIVE_W-1:0] pass_live;  // live phase of the last raw beat taken
  logic pass_all;  // the last pass took every captured beat
  logic verdict_wait;
  logic req_set, req_clear, req_cancel;
  logic req_cap;  // the request waits for the capture in progress
  logic cmd_accept, req_cap_set, req_dropped;
  logic in_flight;  // the pass's last beat has entered and its status is not posted
  logic abort_posted;  // the status of a pass cut short was posted in the clock before

  // Command outcomes are seen in the clock of the command. An auto-retry
  // request is seen as REPLAY_PENDING rising after a live sector's status.
  // A capture that stops early cancels only a request made for it.
  assign in_flight = verdict_wait || (fe_eos && fe_replay);
  assign cmd_accept = cmd_valid && (cmd_op == CRB_CMD_REPLAY) && !buf_err[CRB_BUF_ERR_TAG] &&
      !buf_err[CRB_BUF_ERR_BUSY];
  assign req_cap_set = cmd_accept && (buf_state == CRB_BUF_CAPTURING) && (cmd_tag == buf_tag);
  assign req_set = cmd_accept || (replay_pending && auto_q);
  assign req_clear = replay_done;
  assign req_dropped = buf_err[CRB_BUF_ERR_CANCELLED] && ((req && req_cap) || req_cap_set);
  assign req_cancel = cmd_valid && (cmd_op == CRB_CMD_CANCEL) && replay_pending && !in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req <= 1'b0;
      req_cap <= 1'b0;
      pending_q <= 1'b0;
      auto_q <= 1'b0;
      pass_open <= 1'b0;
      pass_started <= 1'b0;
      pass_preempted <= 1'b0;
      pass_framed <= 1'b0;
      pass_read <= '0;
      pass_live <= '0;
      pass_all <= 1'b0;
      verdict_wait <= 1'b0;
      abort_posted <= 1'b0;
    end else begin
      pending_q <= replay_pending;
      abort_posted <= sync_done && sync_replay && sync_abort;
      auto_q <= sync_done && !sync_replay && auto_retry && held_valid && (sync_tag == held_tag) &&
          |({sync_miss, flt_kinds} & flt_autolock);
      req <= ((req && !req_clear) || req_set) && !req_cancel && !req_dropped;
      // A REPLAY whose capture is discarded in its own clock never waits
      if (held_take || req_dropped || req_cancel) req_cap <= 1'b0;
      else if (req_cap_set) req_cap <= 1'b1;
      if (pass_start) begin
        pass_open <= 1'b1;
        pass_started <= 1'b0;
        pass_preempted <= 1'b0;
        pass_read <= '0;
        pass_all <= 1'b0;
      end
      if (raw_take) begin
        pass_read <= pass_read + 1'b1;
        pass_live <= raw_live;
        if (raw_last) pass_all <= (pass_read + 1'b1 == held_len);
      end
      if (rpl_sos) pass_started <= 1'b1;
      if (pass_start) pass_framed <= 1'b0;
      else if (dec_pass_last && pass_open) pass_framed <= 1'b1;
      if (pass_abort) begin
        pass_open <= 1'b0;
        pass_preempted <= 1'b1;
      end
      if (fe_eos && fe_replay && !preempt) pass_open <= 1'b0;
      if (fe_eos && fe_replay) verdict_wait <= 1'b1;
      if (sync_done && sync_replay) verdict_wait <= 1'b0;
    end
  end

  // TIMING MODE AND SLEW BEAT
  logic mode_pick_q;
  logic [SLEW_DELAY-1:0] slew_line;
  logic slew_seen;
  logic [IDX_W-1:0] slew_index;
  logic [LIVE_W-1:0] slew_index_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_pick_q <= 1'b0;
      slew_line <= '0;
      slew_seen <= 1'b0;
      slew_index <= '0;
      slew_index_live <= '0;
      held_slew <= '0;
    end else begin
      if (take_tail) held_slew <= slew_seen ? slew_index : '0;
      mode_pick_q <= (alt_tr_mode == CRB_TR_MODE_RETIMED) ||
          ((alt_tr_mode == CRB_TR_MODE_AUTO) && capt_lock_lost);
      slew_line <= {slew_line[SLEW_DELAY-2:0], tr_slew_done};
      if (capt_beat && capt_first) begin
        slew_seen <= slew_line[SLEW_DELAY-1];
        slew_index <= '0;
        slew_index_live <= live_in;
      end else if (capt_beat && slew_line[SLEW_DELAY-1] && !slew_seen) begin
        slew_seen <= 1'b1;
        slew_index <= cap_index[IDX_W-1:0];
        slew_index_live <= live_in;
      end
    end
  end

  // FREQUENCY SEED
  // Live sectors are numbered as they start. A take belongs to the latest
  // one once it has run for 8 clocks and to the one before it until then.
  // The seed of a capture is its sector's last take up to its completion,
  // and a later take of its sector still reaches it while it is held.
  // Timing recovery takes only inside a live sector, so the environment
  // gives no take while drained or within 8 clocks of a replay beat.
  localparam int SEED_AGE = 8;

  logic [3:0] replay_age, replay_age_now;

  assign replay_age_now = (fe_valid && fe_replay) ? '0 : replay_age;

  always_comb begin
    assume (!tr_seed_take || (!drained && replay_age_now >= SEED_AGE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) replay_age <= 4'(SEED_AGE);
    else replay_age <= (replay_age_now >= SEED_AGE) ? 4'(SEED_AGE) : replay_age_now + 4'd1;
  end

  logic live_start;
  logic [2:0] live_id, live_id_now, seed_owner;
  logic [3:0] live_age, live_age_now;
  logic cap_running;
  logic [2:0] run_id, run_id_now, done_id;
  logic [FREQ_W-1:0] run_seed, done_seed;
  logic run_seed_valid, done_seed_valid, done_any;
  logic take_run, take_done;
  logic [FREQ_W-1:0] freq_seed_q;
  logic freq_seed_valid_q;

  assign live_start = fe_valid && !fe_replay && fe_sos;
  assign live_id_now = live_start ? live_id + 3'd1 : live_id;
  assign live_age_now = live_start ? '0 : live_age;
  assign seed_owner = (live_age_now >= SEED_AGE) ? live_id_now : live_id_now - 3'd1;
  assign run_id_now = (capt_beat && capt_first) ? live_id_now : run_id;
  assign take_run = tr_seed_take && cap_running && (seed_owner == run_id);
  assign take_done = tr_seed_take && done_any && (seed_owner == done_id);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_id <= '0;
      live_age <= 4'(SEED_AGE);
      cap_running <= 1'b0;
      run_id <= '0;
      done_id <= '0;
      run_seed <= '0;
      run_seed_valid <= 1'b0;
      done_seed <= '0;
      done_seed_valid <= 1'b0;
      done_any <= 1'b0;
      freq_seed_q <= '0;
      freq_seed_valid_q <= 1'b0;
    end else begin
      live_id <= live_id_now;
      live_age <= (live_age_now >= SEED_AGE) ? 4'(SEED_AGE) : live_age_now + 4'd1;
      freq_seed_q <= freq_seed;
      freq_seed_valid_q <= freq_seed_valid;
      if (capt_beat && capt_first) begin
        cap_running <= !held_take;
        run_id <= live_id_now;
        run_seed <= '0;
        run_seed_valid <= 1'b0;
      end else if (held_take || capt_kill) begin
        cap_running <= 1'b0;
      end
      if (take_run) begin
        run_seed <= tr_freq;
        run_seed_valid <= 1'b1;
      end
      if (take_done) begin
        done_seed <= tr_freq;
        done_seed_valid <= 1'b1;
      end
      if (held_take) begin
        done_any <= 1'b1;
        done_id <= run_id_now;
        done_seed <= take_run ? tr_freq : (capt_beat && capt_first) ? '0 : run_seed;
        done_seed_valid <= take_run || (run_seed_valid && !(capt_beat && capt_first));
      end
    end
  end

  // PASS PROGRESS
  // A pass that starts in clock c posts its status, complete or aborted, by
  // clock c + 3 + N + X + Q: three clocks to the first raw beat, one
  // captured beat per clock, X = ITP_STALLS + ITP_TAIL to its last beat and
  // one more to the front end, and Q = POST to the status.
  localparam int PASS_FETCH = 3;
  localparam int PASS_END = ITP_STALLS + ITP_TAIL;
  localparam int LIMIT_W = $clog2(PASS_FETCH + BUF_BEATS + PASS_END + POST + 2);

  logic pass_wait;
  logic [LIMIT_W-1:0] pass_age;
  logic [LIMIT_W-1:0] pass_limit;
  logic pass_status;

  assign pass_status = sync_done && sync_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_wait <= 1'b0;
      pass_age <= '0;
      pass_limit <= '0;
    end else if (pass_start) begin
      pass_wait <= 1'b1;
      pass_age <= LIMIT_W'(1);
      pass_limit <= LIMIT_W'(PASS_FETCH + PASS_END + POST) + LIMIT_W'(held_len);
    end else if (pass_wait) begin
      if (pass_status) pass_wait <= 1'b0;
      if (pass_age <= pass_limit) pass_age <= pass_age + 1'b1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !init && PART <= 1) begin
      // Nothing is replayed without a request
      assert (!pass_start || req);
      assert (!(fe_valid && fe_replay) || pass_open || pass_abort);

      // A request stays visible until it ends: pending, running or in flight
      assert (!req || replay_pending || replaying || in_flight || replay_done);
      assert (!replay_pending || req || auto_q);

      // Exactly one complete pass per request
      assert (!replay_done || req);
      assert (!replay_done || pass_all || pass_framed);

      // Every beat of a pass in capture order, exactly the captured beats
      if (raw_take) begin
        assert (held_valid);
        assert (pass_open);
        assert ((IDX_W + 1)'(raw_beat) == pass_read);
        assert (pass_read < held_len);
        assert (raw_last == (pass_read + 1'b1 == held_len));
        assert (!(raw_beat == track && held_track_seen) || raw_data == held_track_data);
        assert (!(raw_beat == track && held_track_seen) || raw_live == held_track_live);
        assert ((raw_beat % CRB_RAM_BEATS_PER_WORD == 0) || raw_live == pass_live);
      end
      assert (!pass_start || (rpl_tag == held_tag));
      assert (!(fe_valid && fe_replay) || fe_sb[CRB_SB_TAG_LSB+:CRB_TAG_W] == held_tag);

      // A pre-empted pass that had started is closed and marked
      assert (!pass_abort || preempt);
      assert (!preempt || (fe_eos && fe_replay));
      assert (!pass_abort || !replay_pending);
      assert (!abort_posted || replay_pending);

      // A locked sector is never overwritten, and the port serves one side
      assert (!capt_we || !tag_skip || capt_tail);
      assert (!(capt_we && read_re));
      assert (!read_re || pass_open);

      // The pass's timing mode and the capture's slew beat
      assert (!pass_start || (pass_retimed == mode_pick_q));
      assert (!(take_tail && held_valid) || (slew_beat == (slew_seen ? slew_index : '0)));
      assert (!(take_tail && held_valid) || (slew_live == slew_index_live));
      assert (!pass_start || (freq_seed == done_seed && freq_seed_valid == done_seed_valid));
      assert (!pass_open || pass_start ||
              (freq_seed == freq_seed_q && freq_seed_valid == freq_seed_valid_q));

      // With the tail off a pass reads exactly its sector from slot 0
      assert (read_start_slot == '0);
      assert (!pass_start || ((IDX_W + 1)'(sect_beats) == held_len));

      // A capture starts only with capture enabled on an unlocked buffer
      assert (!capt_first || (capture_en && !tag_skip && !replaying));
    end
  end

  // PROGRESS LEMMAS
  // Each ties the age of a pass to how far it has got. Together they give
  // the bound at once, so PART 2 proves them and PART 3 assumes them and
  // proves the bound. PART 0 asserts all of them.
  logic [6:0] lemma;

  always_comb begin
    // A waiting pass is being read, is ending at the front end, or waits
    // for its status, and nothing else waits
    lemma[0] = (!pass_wait || itp_pass || (fe_eos && fe_replay) || verdict_wait) &&
        (pass_wait || (!itp_pass && !verdict_wait));

    // While read, its bound is fixed by the held capture
    lemma[1] = !itp_pass || (pass_read <= held_len &&
        int'(pass_limit) == PASS_FETCH + PASS_END + POST + int'(held_len));

    // The reader offers a beat in every clock from the third
    lemma[2] = !(itp_pass && !itp_got_last && pass_age >= 3) || raw_valid;

    // Clocks so far against raw beats taken, stalls and tail
    lemma[3] = !(pass_wait && itp_pass && !itp_got_last) ||
        int'(pass_age) <= PASS_FETCH + int'(pass_read) + int'(itp_stalls);
    lemma[4] = !(pass_wait && itp_pass && itp_got_last) ||
        int'(pass_age) <= PASS_FETCH - 1 + int'(pass_read) + int'(itp_stalls) + int'(itp_tail);

    // The end at the front end, then the pass at the head of framing
    lemma[5] = !(pass_wait && fe_eos && fe_replay) || int'(pass_age) + POST <= int'(pass_limit);
    lemma[6] = !verdict_wait || (fl_count != '0 && fl_replay[0] && fl_ended[0] && fl_age[0] != '0 &&
        int'(pass_age) + POST <= int'(pass_limit) + int'(fl_age[0]));

    if (rst_n && !init) begin
      if (PART == 3) begin
        for (int index = 0; index < 7; index++) assume (lemma[index]);
        assume (int'(itp_stalls) <= ITP_STALLS && int'(itp_tail) <= ITP_TAIL &&
                int'(fl_age[0]) <= POST);
      end else if (PART != 1) begin
        for (int index = 0; index < 7; index++) assert (lemma[index]);
        assert (int'(itp_stalls) <= ITP_STALLS && int'(itp_tail) <= ITP_TAIL &&
                int'(fl_age[0]) <= POST);
      end

      // A pass that starts ends in its status within the bound
      if (PART != 1 && PART != 2) assert (!pass_wait || pass_age <= pass_limit);
    end
  end

  // REACHABILITY
  logic rerun;  // a pre-empted request has started again

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rerun <= 1'b0;
    else if (pass_start && pass_preempted && req) rerun <= 1'b1;
    else if (replay_done) rerun <= 1'b0;
  end

  always_comb begin
    if (rst_n && !init) begin
      cover (replay_done && pass_all);
      cover (replay_done && rerun);
      cover (preempt);
      cover (buf_err[CRB_BUF_ERR_OVERFLOW] && buf_err[CRB_BUF_ERR_CANCELLED]);
      cover (buf_err[CRB_BUF_ERR_CANCELLED] && !buf_err[CRB_BUF_ERR_OVERFLOW]);
      cover (replay_done && pass_preempted && !rerun);
      cover (capt_tail && held_valid && freq_seed_valid);
      cover (held_take && !(capt_beat && fe_eos));
      cover (pass_wait && pass_status && pass_age == pass_limit);
      cover (raw_take && held_slew > track_first + 2 && held_slew < track_first + SLOTS &&
             raw_beat == track && held_track_seen);
    end
  end

endmodule
