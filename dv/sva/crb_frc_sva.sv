// Sequencer, replay buffer and replay pass checks for crb_frc.
module crb_frc_sva (
    input logic clk,
    input logic rst_n,
    input logic [47:0] adc_data,
    input logic read_gate,
    input logic regs_capture_en,
    input logic [4:0] regs_capt_tail,
    input logic regs_auto_retry,
    input logic regs_cmd_valid,
    input logic [2:0] regs_cmd_op,
    input logic [7:0] regs_cmd_tag,
    input logic [4:0] regs_flt_autolock,
    input logic [1:0] regs_alt_tr_mode,
    input logic tr_lock,
    input logic tr_lol,
    input logic tr_slew_done,
    input logic [6:0] tr_phase_word,
    input logic tr_seed_take,
    input logic [19:0] tr_freq,
    input logic sync_done,
    input logic sync_miss,
    input logic sync_replay,
    input logic [7:0] sync_tag,
    input logic sync_abort,
    input logic [3:0] flt_kinds,
    input logic dec_last,
    input logic dec_replay,
    input logic dec_abort,
    input logic itp_raw_ready,
    input logic itp_valid,
    input logic [47:0] frc_adc_data,
    input logic [13:0] frc_sb,
    input logic [13:0] sfe_sb,
    input logic [63:0] frc_rpl_data,
    input logic [7:0] frc_rpl_fullscale,
    input logic [3:0] flt_active,  // detectors on the beat at the front-end output
    input logic flt_span,
    input logic frc_drained,
    input logic frc_late_event,
    input logic frc_in_sector,
    input logic [7:0] frc_next_tag,
    input logic frc_start,
    input logic [6:0] frc_flight_cnt,
    input logic frc_preempt,
    input logic frc_replaying,
    input logic frc_tag_skip,
    input logic [2:0] frc_buf_state,
    input logic frc_replay_pending,
    input logic [7:0] frc_buf_tag,
    input logic [3:0] frc_buf_err,
    input logic frc_replay_done,
    input logic frc_raw_valid,
    input logic [47:0] frc_raw_data,
    input logic [12:0] frc_raw_beat,
    input logic frc_raw_last,
    input logic frc_pass_start,
    input logic frc_pass_abort,
    input logic frc_pass_retimed,
    input logic frc_rpl_retimed,
    input logic frc_capt_lock_lost,
    input logic [12:0] frc_slew_beat,
    input logic [15:0] frc_slew_live,
    input logic [15:0] frc_raw_live,
    input logic [19:0] frc_freq_seed,
    input logic frc_freq_seed_valid,
    input logic rpl_beat,
    input logic rpl_sos,
    input logic capt_beat,  // the capture takes the sector beat on frc_sb
    input logic capt_first,  // first beat of a capture
    input logic capt_kill,  // the capture is discarded or overflows
    input logic capt_kill_write,  // the copy of capt_kill for the RAM strobe
    input logic capt_write,  // the packer writes the beat on frc_adc_data
    input logic [12:0] frc_sect_beats,
    input logic capt_we,
    input logic read_re,
    input logic held_take  // a completed capture becomes the held sector
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  logic valid;
  logic sos;
  logic eos;
  logic replay;
  logic live;
  logic [CRB_TAG_W-1:0] tag;

  assign valid  = frc_sb[CRB_SB_VALID];
  assign sos    = frc_sb[CRB_SB_SOS];
  assign eos    = frc_sb[CRB_SB_EOS];
  assign replay = frc_sb[CRB_SB_REPLAY];
  assign live   = valid && !replay;
  assign tag    = frc_sb[CRB_SB_TAG_LSB+:CRB_TAG_W];

  // Two clocks of history are needed before the past values mean anything
  logic [1:0] warm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (warm != 2'b11) begin
      warm <= warm + 2'b01;
    end
  end

  // ENTERING BEAT
  a_beat_two_clocks_behind :
  assert property (@(posedge clk) disable iff (!rst_n) live && warm == 2'b11 |-> frc_adc_data == $past(
      adc_data, 2
  ));

  a_gate_high_for_beat :
  assert property (@(posedge clk) disable iff (!rst_n) live && warm == 2'b11 |-> $past(
      read_gate, 2
  ));

  a_end_sees_gate_low :
  assert property (@(posedge clk) disable iff (!rst_n) live && eos |-> !$past(read_gate));

  a_no_end_while_gate_high :
  assert property (@(posedge clk) disable iff (!rst_n) live && !eos |-> $past(read_gate));

  a_no_fault_bit :
  assert property (@(posedge clk) disable iff (!rst_n) !frc_sb[CRB_SB_FAULT]);

  a_in_sector_leads_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frc_in_sector |=> live);

  // LATE START AND TAGS
  a_late_has_event :
  assert property (@(posedge clk) disable iff (!rst_n) live && sos && frc_sb[CRB_SB_LATE] |-> $past(
      frc_late_event
  ));

  a_tag_from_counter :
  assert property (@(posedge clk) disable iff (!rst_n) live && sos && warm == 2'b11 |-> tag == $past(
      frc_next_tag, 2
  ));

  a_counter_steps_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) frc_start |=> frc_next_tag != $past(
      frc_next_tag
  ));

  // DRAINED
  a_drained_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n) frc_drained |-> !valid && !frc_in_sector);

  a_done_has_sector :
  assert property (@(posedge clk) disable iff (!rst_n) sync_done |-> frc_flight_cnt != '0);

  a_count_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) frc_start && !sync_done |-> frc_flight_cnt != '1);

  c_late_start :
  cover property (@(posedge clk) disable iff (!rst_n) live && sos && frc_sb[CRB_SB_LATE]);

  c_late_no_sector :
  cover property (@(posedge clk) disable iff (!rst_n) frc_late_event && !read_gate);

  // LIVE PHASE OF THE ENTERING BEAT
  // The word is unwrapped every clock, and the beat on frc_sb was sampled
  // by the word of five clocks before.
  localparam int LIVE_DELAY = 5;

  logic [6:0] live_word_q;
  logic [15:0] live_line[LIVE_DELAY];
  logic [15:0] beat_live;

  assign beat_live = live_line[LIVE_DELAY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_word_q <= '0;
      for (int stage = 0; stage < LIVE_DELAY; stage++) live_line[stage] <= '0;
    end else begin
      live_word_q  <= tr_phase_word;
      live_line[0] <= live_line[0] + 16'($signed(tr_phase_word - live_word_q));
      for (int stage = 1; stage < LIVE_DELAY; stage++) live_line[stage] <= live_line[stage-1];
    end
  end

  // SHADOW OF THE CAPTURES
  // Every beat of the capture in progress and of the held sector, from the
  // live beats the buffer chose to capture, with their live phases, and the
  // beats of their tails. A capture that ends before the held sector's
  // status is posted becomes held when the buffer takes it, and the
  // capture's own beats stay in cap_beats until then, since no capture
  // starts in between.
  logic [CRB_ADC_BUS_W-1:0] cap_beats[CRB_RAM_BEATS];
  logic [CRB_ADC_BUS_W-1:0] held_beats[CRB_RAM_BEATS];
  logic [15:0] cap_live[CRB_RAM_BEATS];
  logic [15:0] held_live[CRB_RAM_BEATS];
  int unsigned cap_len;
  int unsigned cap_index;
  logic [CRB_TAG_W-1:0] cap_tag;
  logic held_valid;
  int unsigned held_len;
  logic [CRB_TAG_W-1:0] held_tag;
  logic capt_closed;  // the clock after a capture's last sector beat
  logic tail_after;  // the clock after a tail beat
  logic take_after;
  logic cap_waiting;  // the last capture ended and is not taken or dropped
  logic take_now;

  assign cap_index = capt_first ? 0 : cap_len;
  assign take_now  = held_take && !(capt_beat && eos);

  // CAPTURE TAILS
  // After its last sector beat a capture writes the next CAPT_TAIL beats,
  // fewer where that would wrap onto its own first word. A capture that
  // starts while a tail is written starts in the slot the tail has reached,
  // and a capture dropped while it waits loses its tail. The tail owed to the
  // held sector and the one owed to a waiting capture run side by side. A
  // capture dropped while the open word holds beats of the held sector's
  // tail that no later beat will follow writes one more beat to close it.
  int unsigned held_tail_left;  // tail beats still to come, held sector
  int unsigned held_rec;  // beats recorded for the held sector, tail included
  int unsigned held_tail;  // tail granted to the held sector
  int unsigned held_slot;  // slot of its first beat
  logic held_joined;  // a later capture continued the held sector's stream
  int unsigned cap_tail_left;
  int unsigned cap_rec;
  int unsigned cap_tail;
  int unsigned cap_slot;
  int unsigned stream_slot;  // slot of the next beat written
  logic tail_cut;
  logic tail_running;
  logic held_tail_beat;
  logic cap_tail_beat;
  logic stream_expected;
  logic held_word;  // the open word holds beats of the held sector's tail
  logic held_word_q;
  logic close_beat;
  int unsigned start_slot;  // slot of the beat in this clock when it opens a capture
  int unsigned slot_now;
  int unsigned granted;

  assign tail_cut = capt_kill && cap_waiting;
  assign held_tail_beat = held_tail_left != 0;
  assign cap_tail_beat = cap_tail_left != 0 && !tail_cut;
  assign tail_running = held_tail_left != 0 || cap_tail_left != 0;
  assign close_beat = capt_kill && !held_tail_beat && held_word_q;
  assign stream_expected = capt_beat || held_tail_beat || cap_tail_beat || close_beat;
  assign held_word = held_word_q && !(capt_beat && capt_first && !tail_running);
  assign start_slot = tail_running ? stream_slot : 0;
  assign slot_now = (capt_beat && capt_first) ? start_slot : stream_slot;
  assign granted = ((capt_first ? start_slot : cap_slot) + cap_index + 1 + 32'(regs_capt_tail) > CRB_RAM_BEATS) ?
      CRB_RAM_BEATS - (capt_first ? start_slot : cap_slot) - cap_index - 1 : 32'(regs_capt_tail);

  a_stream_beat :
  assert property (@(posedge clk) disable iff (!rst_n) capt_write == stream_expected);

  a_sector_beats :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> 32'(frc_sect_beats) == held_len);

  a_held_tail_done_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) held_take |-> held_tail_left == 0);

  c_tail_cut_short :
  cover property (@(posedge clk) disable iff (!rst_n) capt_beat && eos && granted < 32'(regs_capt_tail));

  c_start_in_tail :
  cover property (@(posedge clk) disable iff (!rst_n) capt_beat && capt_first && tail_running);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_len <= 0;
      cap_tag <= '0;
      held_valid <= 1'b0;
      held_len <= 0;
      held_tag <= '0;
      capt_closed <= 1'b0;
      tail_after <= 1'b0;
      held_word_q <= 1'b0;
      take_after <= 1'b0;
      cap_waiting <= 1'b0;
      held_tail_left <= 0;
      held_rec <= 0;
      held_tail <= 0;
      held_slot <= 0;
      held_joined <= 1'b0;
      cap_tail_left <= 0;
      cap_rec <= 0;
      cap_tail <= 0;
      cap_slot <= 0;
      stream_slot <= 0;
    end else begin
      capt_closed <= capt_beat && eos;
      tail_after <= held_tail_beat || cap_tail_beat || close_beat;
      held_word_q <= stream_expected && slot_now != CRB_RAM_BEATS_PER_WORD - 1 && (held_word || held_tail_beat);
      take_after <= held_take;
      if (capt_beat) begin
        cap_len <= cap_index + 1;
        if (capt_first) cap_tag <= tag;
        if (cap_index < CRB_RAM_BEATS) begin
          cap_beats[cap_index] <= frc_adc_data;
          cap_live[cap_index]  <= beat_live;
        end
      end
      if (capt_beat && eos && !held_take) cap_waiting <= 1'b1;
      if (held_take || capt_kill) cap_waiting <= 1'b0;
      if (held_take) begin
        held_valid <= 1'b1;
        held_len <= take_now ? cap_len : cap_index + 1;
        held_tag <= (capt_beat && capt_first) ? tag : cap_tag;
        for (int beat = 0; beat < CRB_RAM_BEATS; beat++) begin
          held_beats[beat] <= (capt_beat && beat == cap_index) ? frc_adc_data : cap_beats[beat];
          held_live[beat]  <= (capt_beat && beat == cap_index) ? beat_live : cap_live[beat];
        end
      end

      // Tails, after the copy so that a tail beat of this clock lands
      if (stream_expected) stream_slot <= (slot_now + 1) % CRB_RAM_BEATS_PER_WORD;
      if (capt_beat && capt_first) begin
        cap_slot <= start_slot;
        if (held_tail_left != 0) held_joined <= 1'b1;
      end
      if (held_tail_beat) begin
        held_tail_left <= held_tail_left - 1;
        held_rec <= held_rec + 1;
        if (held_rec < CRB_RAM_BEATS) begin
          held_beats[held_rec] <= frc_adc_data;
          held_live[held_rec]  <= beat_live;
        end
      end
      if (cap_tail_beat) begin
        cap_tail_left <= cap_tail_left - 1;
        cap_rec <= cap_rec + 1;
        if (cap_rec < CRB_RAM_BEATS) begin
          cap_beats[cap_rec] <= frc_adc_data;
          cap_live[cap_rec]  <= beat_live;
          if (held_take) begin
            held_beats[cap_rec] <= frc_adc_data;
            held_live[cap_rec]  <= beat_live;
          end
        end
      end
      if (tail_cut) cap_tail_left <= 0;
      if (capt_beat && eos && !held_take) begin
        cap_tail_left <= granted;
        cap_tail <= granted;
        cap_rec <= cap_index + 1;
      end
      // A capture taken while its tail runs hands the rest of the tail to the held sector
      if (held_take) begin
        held_tail_left <= (capt_beat && eos) ? granted : cap_tail_beat ? cap_tail_left - 1 : cap_tail_left;
        held_rec <= (capt_beat && eos) ? cap_index + 1 : cap_tail_beat ? cap_rec + 1 : cap_rec;
        held_tail <= (capt_beat && eos) ? granted : cap_tail;
        held_slot <= (capt_beat && capt_first) ? start_slot : cap_slot;
        held_joined <= 1'b0;
        cap_tail_left <= 0;
      end
    end
  end

  a_take_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) held_take |-> (capt_beat && eos) || cap_waiting);

  a_no_beat_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cap_waiting |-> !capt_beat);

  c_take_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) take_now);

  c_drop_after_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cap_waiting && capt_kill);

  // SLEW BEAT OF THE CAPTURE
  // The first slew end seen by a captured beat, 5 clocks after the pulse
  logic [LIVE_DELAY-1:0] slew_line;
  logic slew_seen;
  int unsigned slew_index;
  int unsigned held_slew;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_line <= '0;
      slew_seen <= 1'b0;
      slew_index <= 0;
      held_slew <= 0;
    end else begin
      if (take_after) held_slew <= slew_seen ? slew_index : 0;
      slew_line <= {slew_line[LIVE_DELAY-2:0], tr_slew_done};
      if (capt_beat && capt_first) begin
        slew_seen  <= slew_line[LIVE_DELAY-1];
        slew_index <= 0;
      end else if (capt_beat && slew_line[LIVE_DELAY-1] && !slew_seen) begin
        slew_seen  <= 1'b1;
        slew_index <= cap_index;
      end
    end
  end

  // FREQUENCY SEED OF THE CAPTURE
  // Live sectors are numbered as they start. A take belongs to the latest
  // one once it has run for 8 clocks and to the one before it until then.
  // A capture keeps its sector's last take up to the clock it becomes held,
  // and a later take of its sector still reaches it while it is held.
  int unsigned live_id;
  int unsigned live_id_now;
  int unsigned live_age;
  int unsigned live_age_now;
  int unsigned seed_owner;
  logic cap_running;
  int unsigned run_id;
  int unsigned run_id_now;
  int unsigned done_id;
  logic done_any;
  logic [19:0] run_seed;
  logic run_seed_valid;
  logic [19:0] done_seed;
  logic done_seed_valid;
  logic take_run;
  logic take_done;

  assign live_id_now = (live && sos) ? live_id + 1 : live_id;
  assign live_age_now = (live && sos) ? 0 : live_age;
  assign seed_owner = (live_age_now >= 8) ? live_id_now : live_id_now - 1;
  assign run_id_now = (capt_beat && capt_first) ? live_id_now : run_id;
  assign take_run = tr_seed_take && cap_running && seed_owner == run_id;
  assign take_done = tr_seed_take && done_any && seed_owner == done_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_id <= 0;
      live_age <= 8;
      cap_running <= 1'b0;
      run_id <= 0;
      done_id <= 0;
      done_any <= 1'b0;
      run_seed <= '0;
      run_seed_valid <= 1'b0;
      done_seed <= '0;
      done_seed_valid <= 1'b0;
    end else begin
      live_id  <= live_id_now;
      live_age <= (live_age_now >= 8) ? 8 : live_age_now + 1;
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

  // SHADOW OF THE REQUEST AND THE PASS
  logic req;  // an accepted REPLAY or auto-retry has not ended
  logic req_cap;  // the request waits for the capture in progress
  logic auto_q;
  logic pass_open;
  logic pass_framed;  // the pass's last data beat has left framing
  int unsigned pass_read;
  logic pass_all;
  logic verdict_wait;
  logic raw_take;
  logic in_flight;
  logic cmd_accept;
  logic req_cap_set;
  logic req_dropped;
  logic req_cancel;
  logic [15:0] pass_live;  // live phase of the last raw beat taken
  int live_word_first;  // beat in slot 0 of the word, below 0 in a word shared with the tail before
  int live_slot_beat;
  int live_kept;  // beat whose live phase its word keeps
  logic live_known;  // that beat is in the shadow's record
  int unsigned read_len;  // raw beats a pass reads

  // Slot 2, or the last beat written when the word ends before it, or the
  // slew beat in a later slot. A slot 2 beat ahead of the sector or past the
  // beats of a stream that a later capture continued is not in the record.
  assign live_word_first = int'(((pass_read + held_slot) / CRB_RAM_BEATS_PER_WORD) * CRB_RAM_BEATS_PER_WORD) -
      int'(held_slot);
  assign live_slot_beat = live_word_first + CRB_LIVE_PHASE_SLOT;
  assign live_kept = (int'(held_slew) > live_slot_beat && int'(held_slew) < live_word_first + CRB_RAM_BEATS_PER_WORD) ?
      int'(held_slew) : (live_slot_beat < int'(held_rec)) ? live_slot_beat : int'(held_rec) - 1;
  assign live_known = live_kept >= 0 && live_kept < CRB_RAM_BEATS &&
      (live_kept != int'(held_rec) - 1 || live_slot_beat < int'(held_rec) || !held_joined);
  assign read_len = held_len + (frc_pass_retimed ? held_tail : 0);

  assign raw_take = frc_raw_valid && itp_raw_ready;
  assign in_flight = verdict_wait || (valid && replay && eos);
  assign cmd_accept = regs_cmd_valid && (regs_cmd_op == CRB_CMD_REPLAY) &&
      !frc_buf_err[CRB_BUF_ERR_TAG] && !frc_buf_err[CRB_BUF_ERR_BUSY];
  assign req_cap_set = cmd_accept && (frc_buf_state == CRB_BUF_CAPTURING) &&
      (regs_cmd_tag == frc_buf_tag);
  assign req_dropped = frc_buf_err[CRB_BUF_ERR_CANCELLED] && ((req && req_cap) || req_cap_set);
  assign req_cancel = regs_cmd_valid && (regs_cmd_op == CRB_CMD_CANCEL) && frc_replay_pending &&
      !in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req <= 1'b0;
      req_cap <= 1'b0;
      auto_q <= 1'b0;
      pass_open <= 1'b0;
      pass_framed <= 1'b0;
      pass_read <= 0;
      pass_all <= 1'b0;
      verdict_wait <= 1'b0;
      pass_live <= '0;
    end else begin
      auto_q <= sync_done && !sync_replay && regs_auto_retry && held_valid &&
          (sync_tag == held_tag) && |({sync_miss, flt_kinds} & regs_flt_autolock);
      req <= ((req && !frc_replay_done) || cmd_accept || (frc_replay_pending && auto_q)) &&
          !req_cancel && !req_dropped;
      // A REPLAY whose capture is discarded in its own clock never waits
      if (held_take || req_dropped || req_cancel) req_cap <= 1'b0;
      else if (req_cap_set) req_cap <= 1'b1;
      if (frc_pass_start) begin
        pass_open <= 1'b1;
            pass_read <= 0;
        pass_all <= 1'b0;
      end
      if (raw_take) begin
        pass_read <= pass_read + 1;
        pass_live <= frc_raw_live;
        if (pass_read + 1 == held_len) pass_all <= 1'b1;
      end
      if (frc_pass_start) pass_framed <= 1'b0;
      else if (dec_last && dec_replay && !dec_abort && pass_open) pass_framed <= 1'b1;
      if (frc_pass_abort) begin
        pass_open <= 1'b0;
      end
      if (valid && replay && eos && !frc_preempt) pass_open <= 1'b0;
      if (valid && replay && eos) verdict_wait <= 1'b1;
      if (sync_done && sync_replay) verdict_wait <= 1'b0;
    end
  end

  // REQUESTS AND PASSES
  a_pass_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) frc_pass_start |-> req);

  a_replay_beat_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) valid && replay |-> pass_open || frc_pass_abort);

  a_request_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      req |-> frc_replay_pending || frc_replaying || in_flight || frc_replay_done);

  a_pending_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) frc_replay_pending |-> req || auto_q);

  a_done_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) frc_replay_done |-> req);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) frc_replay_done |-> pass_all || pass_framed);

  // RAW STREAM
  a_raw_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) raw_take |-> pass_open && held_valid);

  a_raw_order :
  assert property (@(posedge clk) disable iff (!rst_n) raw_take |-> 32'(frc_raw_beat) == pass_read);

  a_raw_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) raw_take |-> pass_read < read_len && pass_read < held_rec);

  a_raw_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_take |-> frc_raw_last == (pass_read + 1 == read_len));

  a_raw_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_take && pass_read < CRB_RAM_BEATS |-> frc_raw_data == held_beats[pass_read]);

  a_raw_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_take && live_known |-> frc_raw_live == held_live[live_kept]);

  a_raw_live_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_take && ((pass_read + held_slot) % CRB_RAM_BEATS_PER_WORD != 0) && pass_read != 0 |->
      frc_raw_live == pass_live);

  a_replay_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && replay |-> $past(rpl_beat) && (sos == $past(rpl_sos)));

  a_pass_tag :
  assert property (@(posedge clk) disable iff (!rst_n) valid && replay |-> tag == held_tag);

  // PRE-EMPTION
  a_preempt_marked :
  assert property (@(posedge clk) disable iff (!rst_n) frc_pass_abort |-> frc_preempt);

  a_preempt_closes :
  assert property (@(posedge clk) disable iff (!rst_n) frc_preempt |-> valid && replay && eos);

  a_preempt_running :
  assert property (@(posedge clk) disable iff (!rst_n) frc_pass_abort |-> !frc_replay_pending);

  a_cut_pass_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_done && sync_replay && sync_abort |=> frc_replay_pending);

  // BUFFER PORT
  a_locked_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) capt_we |-> !frc_tag_skip || capt_closed || tail_after);

  a_port_one_side :
  assert property (@(posedge clk) disable iff (!rst_n) !(capt_we && read_re));

  a_write_stop_copy :
  assert property (@(posedge clk) disable iff (!rst_n) capt_kill_write == capt_kill);

  a_read_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) read_re |-> pass_open);

  a_capture_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      capt_first |-> regs_capture_en && !frc_tag_skip && !frc_replaying);

  // TIMING MODE AND SLEW BEAT
  a_pass_mode :
  assert property (@(posedge clk) disable iff (!rst_n) frc_pass_start |-> frc_pass_retimed == $past(
      (regs_alt_tr_mode == CRB_TR_MODE_RETIMED) ||
          ((regs_alt_tr_mode == CRB_TR_MODE_AUTO) && frc_capt_lock_lost)
  ));

  a_beat_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && replay |-> frc_rpl_retimed == frc_pass_retimed);

  a_slew_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_after && held_valid |-> 32'(frc_slew_beat) == (slew_seen ? slew_index : 0));

  a_slew_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_after && held_valid |-> frc_slew_live == held_live[slew_seen ? slew_index : 0]);

  a_slew_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_open && !frc_pass_start |-> $stable(frc_slew_beat) && $stable(frc_slew_live));

  a_freq_seed :
  assert property (@(posedge clk) disable iff (!rst_n)
      frc_pass_start |-> frc_freq_seed == done_seed && frc_freq_seed_valid == done_seed_valid);

  a_freq_seed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_open && !frc_pass_start |-> $stable(frc_freq_seed) && $stable(frc_freq_seed_valid));

  // PASS PROGRESS
  // A pass that starts posts its status, complete or aborted, by clock
  // c + 3 + N + X + Q of its start c: three clocks to the first raw beat,
  // one captured beat per clock, X to its last beat at the front end and Q
  // to the status.
  localparam int PASS_FETCH = 3;
  localparam int PASS_END_HELD = 5;
  localparam int PASS_END_RETIMED = 19;
  localparam int PASS_POST = 78;

  logic pass_wait;
  int unsigned pass_age;
  int unsigned pass_limit;
  wire pass_status = sync_done && sync_replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_wait <= 1'b0;
      pass_age <= 0;
      pass_limit <= 0;
    end else if (frc_pass_start) begin
      pass_wait <= 1'b1;
      pass_age <= 1;
      pass_limit <= PASS_FETCH + held_len + (frc_pass_retimed ? PASS_END_RETIMED : PASS_END_HELD) +
          PASS_POST;
    end else if (pass_wait) begin
      if (pass_status) begin
        pass_wait <= 1'b0;
      end
      pass_age <= pass_age + 1;
    end
  end

  a_pass_progress :
  assert property (@(posedge clk) disable iff (!rst_n) pass_wait |-> pass_age <= pass_limit);

  // LOCK_LOST OF A CAPTURE
  // Timing recovery restarts tr_lol when a sector's first beat leaves the
  // front end, so a loss of lock it shows before that belongs to the sector
  // before and never reaches the capture.
  logic lol_own;  // the capture's first beat has left the front end
  logic lol_seen;
  logic lol_last;  // the rule as it stood at the capture's last beat
  wire sfe_first = sfe_sb[CRB_SB_VALID] && sfe_sb[CRB_SB_SOS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lol_own  <= 1'b0;
      lol_seen <= 1'b0;
      lol_last <= 1'b0;
    end else begin
      if (capt_beat && capt_first) begin
        lol_own  <= 1'b0;
        lol_seen <= 1'b0;
      end else begin
        if (sfe_first) lol_own <= 1'b1;
        if (capt_beat && lol_own && tr_lol) lol_seen <= 1'b1;
      end
      if (capt_beat && eos) begin
        lol_last <= ((lol_seen || (lol_own && tr_lol)) && !capt_first) || !tr_lock;
      end
    end
  end

  a_capture_lock_lost :
  assert property (@(posedge clk) disable iff (!rst_n) take_after |-> frc_capt_lock_lost == lol_last);

  // COMMAND IN THE CLOCK A CAPTURE COMPLETES
  // It applies to the capture, so a RELEASE withdraws the capture's LOCK.
  wire release_taken = regs_cmd_valid && (regs_cmd_op == CRB_CMD_RELEASE) &&
      !frc_buf_err[CRB_BUF_ERR_BUSY];

  a_release_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) held_take && release_taken |=> !frc_tag_skip);

  c_release_at_take :
  cover property (@(posedge clk) disable iff (!rst_n) held_take && release_taken);

  // CLOSE OF A PASS CUT BEFORE ITS FIRST BEAT
  // The one-beat sector carries zero codes, and no detector judges it. A
  // first beat that the interpolator offers in the clock of the read gate
  // is a real beat.
  logic itp_valid_q;
  wire blank_beat = valid && replay && sos && frc_preempt && !itp_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) itp_valid_q <= 1'b0;
    else itp_valid_q <= itp_valid;
  end

  a_blank_codes :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_beat |-> frc_rpl_data == '0 && frc_rpl_fullscale == '0);

  a_blank_no_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_beat |-> ##CRB_SFE_LATENCY flt_active == '0 && !flt_span);

  c_blank_close :
  cover property (@(posedge clk) disable iff (!rst_n) blank_beat);

  c_replay_done :
  cover property (@(posedge clk) disable iff (!rst_n) frc_replay_done && pass_all);

  c_preempt :
  cover property (@(posedge clk) disable iff (!rst_n) frc_preempt);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) frc_buf_err[CRB_BUF_ERR_OVERFLOW]);

  c_seeded_pass :
  cover property (@(posedge clk) disable iff (!rst_n) frc_pass_start && frc_freq_seed_valid);

  c_late_seed :
  cover property (@(posedge clk) disable iff (!rst_n) take_done && !held_take);

endmodule
