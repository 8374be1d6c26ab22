// Replay buffer controller for capture records, buffer commands, retry and replay passes.
module crb_frc_buf #(
    parameter BUF_WORDS = 1024,
    parameter ADDR_W = 10,
    parameter IDX_W = 13,
    parameter LIVE_W = 16,
    parameter FREQ_W = 20,
    parameter TAIL_W = 5  // narrower than IDX_W
) (
    clk,
    rst_n,
    regs_capture_en,
    regs_auto_retry,
    regs_auto_release,
    regs_cmd_valid,
    regs_cmd_op,
    regs_cmd_tag,
    regs_commit_pending,
    regs_flt_autolock,
    regs_alt_tr_mode,
    regs_capt_tail,
    read_gate,
    seq_beat,
    seq_first,
    seq_last,
    seq_tag,
    seq_live,
    seq_drained,
    seq_gap_met,
    sync_done,
    sync_miss,
    sync_replay,
    sync_tag,
    sync_abort,
    flt_kinds,
    flt_lock_lost,
    flt_rec_done,
    flt_rec_tag,
    flt_rec_first,
    flt_rec_last,
    flt_rec_valid,
    flt_span_overflow,
    tr_lock,
    tr_lol,
    sfe_first,
    tr_slew_done,
    tr_seed_take,
    tr_freq,
    itp_valid,
    itp_sos,
    itp_eos,
    dec_pass_last,
    capt_open_word,
    capt_open_addr,
    capt_slot,
    capt_write,
    capt_first,
    capt_last,
    capt_start_addr,
    capt_kill,
    capt_slew,
    read_start,
    read_stop,
    read_start_addr,
    read_start_slot,
    read_beats,
    rpl_beat,
    rpl_sos,
    rpl_eos,
    rpl_busy,
    rpl_blank,
    rpl_tag,
    frc_pass_start,
    frc_pass_retimed,
    frc_pass_abort,
    frc_preempt,
    frc_replaying,
    frc_tag_skip,
    frc_skip_tag,
    frc_buf_state,
    frc_replay_pending,
    frc_buf_tag,
    frc_buf_err,
    frc_replay_done,
    frc_sect_retimed,
    frc_sect_beats,
    frc_slew_beat,
    frc_slew_live,
    frc_freq_seed,
    frc_freq_seed_valid,
    frc_span_first,
    frc_span_last,
    frc_span_valid,
    frc_capt_lock_lost,
    frc_capt_span_overflow,
    frc_span_count
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam [IDX_W-1:0] BUF_BEATS = BUF_WORDS * CRB_RAM_BEATS_PER_WORD;
  localparam [IDX_W-1:0] IDX_ONE = 1;
  localparam [ADDR_W-1:0] ADDR_ONE = 1;
  localparam SPAN_BUS_W = CRB_SPANS * CRB_BEAT_IDX_W;
  localparam SLEW_DELAY = CRB_LIVE_PHASE_DELAY;
  localparam SLOT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire regs_capture_en;
  input wire regs_auto_retry;
  input wire regs_auto_release;
  input wire regs_cmd_valid;
  input wire [CRB_CMD_OP_W-1:0] regs_cmd_op;
  input wire [CRB_TAG_W-1:0] regs_cmd_tag;
  input wire regs_commit_pending;
  input wire [CRB_FLT_AUTOLOCK_W-1:0] regs_flt_autolock;
  input wire [CRB_TR_MODE_W-1:0] regs_alt_tr_mode;
  input wire [TAIL_W-1:0] regs_capt_tail;
  input wire read_gate;
  input wire seq_beat;  // live beat entering the front end
  input wire seq_first;
  input wire seq_last;
  input wire [CRB_TAG_W-1:0] seq_tag;
  input wire [LIVE_W-1:0] seq_live;  // live phase of the beat
  input wire seq_drained;
  input wire seq_gap_met;
  input wire sync_done;
  input wire sync_miss;
  input wire sync_replay;
  input wire [CRB_TAG_W-1:0] sync_tag;
  input wire sync_abort;
  input wire [CRB_FAULT_KINDS_W-1:0] flt_kinds;
  input wire flt_lock_lost;
  input wire flt_rec_done;  // span record of a live sector that ended
  input wire [CRB_TAG_W-1:0] flt_rec_tag;
  input wire [SPAN_BUS_W-1:0] flt_rec_first;
  input wire [SPAN_BUS_W-1:0] flt_rec_last;
  input wire [CRB_SPANS-1:0] flt_rec_valid;
  input wire flt_span_overflow;
  input wire tr_lock;
  input wire tr_lol;
  input wire sfe_first;  // first beat of a sector at the front-end output
  input wire tr_slew_done;
  input wire tr_seed_take;  // the live integrator is taken as the seed now
  input wire [FREQ_W-1:0] tr_freq;
  input wire itp_valid;
  input wire itp_sos;
  input wire itp_eos;
  input wire dec_pass_last;  // the pass's last data beat leaves the framing stage
  input wire capt_open_word;
  input wire [ADDR_W-1:0] capt_open_addr;
  input wire [SLOT_W-1:0] capt_slot;  // slot of the beat on frc_adc_data
  output wire capt_write;  // the packer writes the beat, sector or tail
  output wire capt_first;
  output wire capt_last;
  output wire capt_kill;
  output wire [ADDR_W-1:0] capt_start_addr;
  output wire capt_slew;
  output wire read_start;
  output wire read_stop;
  output wire [ADDR_W-1:0] read_start_addr;
  output wire [SLOT_W-1:0] read_start_slot;
  output wire [IDX_W-1:0] read_beats;
  output wire rpl_beat;  // replay output beat taken this clock
  output wire rpl_sos;
  output wire rpl_eos;
  output wire rpl_busy;  // a pass owns the front-end input
  output wire rpl_blank;  // one-beat close of a pass cut before its first beat
  output wire [CRB_TAG_W-1:0] rpl_tag;
  output reg frc_pass_start;
  output reg frc_pass_retimed;
  output reg frc_pass_abort;
  output reg frc_preempt;
  output wire frc_replaying;
  output wire frc_tag_skip;
  output wire [CRB_TAG_W-1:0] frc_skip_tag;
  output reg [CRB_BUF_STATE_W-1:0] frc_buf_state;
  output wire frc_replay_pending;
  output wire [CRB_TAG_W-1:0] frc_buf_tag;
  output reg [CRB_BUF_ERR_W-1:0] frc_buf_err;  // events of this clock
  output wire frc_replay_done;
  output wire frc_sect_retimed;
  output wire [IDX_W-1:0] frc_sect_beats;
  output wire [IDX_W-1:0] frc_slew_beat;
  output wire [LIVE_W-1:0] frc_slew_live;
  output wire [FREQ_W-1:0] frc_freq_seed;
  output wire frc_freq_seed_valid;
  output wire [SPAN_BUS_W-1:0] frc_span_first;
  output wire [SPAN_BUS_W-1:0] frc_span_last;
  output wire [CRB_SPANS-1:0] frc_span_valid;
  output wire frc_capt_lock_lost;
  output wire frc_capt_span_overflow;
  output wire [CRB_SPAN_COUNT_W-1:0] frc_span_count;

  // CAPTURE IN PROGRESS
  reg cap_active;
  reg cap_done;  // all beats written, waiting for the held sector's status
  reg [CRB_TAG_W-1:0] cap_tag;
  reg [ADDR_W-1:0] cap_start;
  reg [SLOT_W-1:0] cap_start_slot;
  reg [IDX_W-1:0] cap_limit;  // sector beats that fit from the start slot
  reg [IDX_W-1:0] cap_count;  // beats captured so far
  reg [IDX_W-1:0] cap_tail;  // tail beats granted
  reg cap_lock_req;  // LOCK or REPLAY accepted for this capture
  reg cap_rpl_req;  // REPLAY accepted for this capture
  reg cap_lol;  // loss of lock seen during the capture
  reg cap_tr_own;  // timing recovery has taken the capture's first beat
  reg cap_lock_lost;  // lock state at the last beat
  reg cap_slew_seen;
  reg [IDX_W-1:0] cap_slew;
  reg [LIVE_W-1:0] cap_slew_live;
  reg [FREQ_W-1:0] cap_seed;
  reg cap_seed_valid;
  reg [ADDR_W-1:0] cap_next;  // first word of the next capture
  reg [SPAN_BUS_W-1:0] cap_span_first;
  reg [SPAN_BUS_W-1:0] cap_span_last;
  reg [CRB_SPANS-1:0] cap_span_valid;

  // HELD SECTOR
  reg held_valid;
  reg held_locked;
  reg held_decided;  // its status has been posted
  reg buf_invalid;  // the last capture overflowed
  reg [CRB_TAG_W-1:0] held_tag;
  reg [ADDR_W-1:0] held_start;
  reg [SLOT_W-1:0] held_start_slot;
  reg [IDX_W-1:0] held_count;
  reg [IDX_W-1:0] held_tail;
  reg [IDX_W-1:0] held_slew;
  reg [LIVE_W-1:0] held_slew_live;
  reg [FREQ_W-1:0] held_seed;
  reg held_seed_valid;
  reg held_lock_lost;
  reg [SPAN_BUS_W-1:0] held_span_first;
  reg [SPAN_BUS_W-1:0] held_span_last;
  reg [CRB_SPANS-1:0] held_span_valid;
  reg held_span_overflow;

  // REPLAY REQUEST AND PASS
  reg rpl_pend;  // accepted, waiting to start
  reg rpl_run;  // pass reading the buffer (Replaying)
  reg rpl_wait;  // pass stream ended, its status not yet posted
  reg pass_stream;  // the pass's first beat has entered the front end
  reg pass_preempted;
  reg pass_framed;  // the pass is complete at the framing stage
  reg pass_stop;

  reg [SLEW_DELAY-1:0] slew_pipe;

  // COMMANDS
  wire cmd_lock = regs_cmd_valid && (regs_cmd_op == CRB_CMD_LOCK);
  wire cmd_replay = regs_cmd_valid && (regs_cmd_op == CRB_CMD_REPLAY);
  wire cmd_release = regs_cmd_valid && (regs_cmd_op == CRB_CMD_RELEASE);
  wire cmd_cancel = regs_cmd_valid && (regs_cmd_op == CRB_CMD_CANCEL);
  wire cmd_tag_cap = cap_active && (regs_cmd_tag == cap_tag);
  wire cmd_tag_held = held_valid && (regs_cmd_tag == held_tag);
  wire rpl_busy_any = rpl_pend || cap_rpl_req || rpl_run || rpl_wait;

  wire replay_busy = cmd_replay && rpl_busy_any;
  wire replay_cap = cmd_replay && !rpl_busy_any && cmd_tag_cap;
  wire replay_held = cmd_replay && !rpl_busy_any && !cmd_tag_cap && cmd_tag_held;
  wire replay_bad_tag = cmd_replay && !rpl_busy_any && !cmd_tag_cap && !cmd_tag_held;
  wire lock_cap = cmd_lock && cmd_tag_cap;
  wire lock_held = cmd_lock && !cmd_tag_cap && cmd_tag_held;
  wire lock_bad_tag = cmd_lock && !cmd_tag_cap && !cmd_tag_held;
  wire release_busy = cmd_release && rpl_busy_any;
  wire release_ok = cmd_release && !rpl_busy_any;

  // STATUS OF A LIVE SECTOR
  wire [CRB_FLT_AUTOLOCK_W-1:0] decide_seen = {sync_miss, flt_kinds};
  wire decide_now = sync_done && !sync_replay && held_valid && !held_decided && (sync_tag == held_tag);
  wire decide_lock = decide_now && |(decide_seen & regs_flt_autolock);
  wire decide_retry = decide_lock && regs_auto_retry && !rpl_run && !rpl_wait;

  // The held sector locks in this clock. A capture still running is then
  // discarded, because the held sector's words lie ahead of it.
  wire held_lock_now = lock_held || replay_held || decide_lock;

  // CAPTURE
  // A capture whose last beat comes before the held sector's status is
  // posted stays in progress until then, so that the held sector can still
  // lock on its own status. No other capture starts meanwhile.
  wire live_first = seq_beat && seq_first;
  wire cap_start_now = live_first && regs_capture_en && !held_locked && !rpl_run && !held_lock_now &&
      !cap_active;
  wire cap_on = cap_start_now || (cap_active && !cap_done);
  wire capt_beat;  // the capture takes the sector beat on frc_sb
  wire cap_in = seq_beat && cap_on;
  wire [IDX_W-1:0] cap_index = cap_start_now ? {IDX_W{1'b0}} : cap_count;
  wire cap_overflow = seq_beat && cap_active && !cap_done && (cap_count == cap_limit);
  wire cap_discard = cap_active && held_lock_now;
  wire cap_stop = cap_overflow || cap_discard;

  // The write strobe of the RAM takes its own copy of cap_stop, formed from
  // each lock term, so the wide fanout of cap_stop stays off the path from
  // the command and status ports to the RAM.
  wire cap_stop_write = cap_overflow || (cap_active && lock_held) || (cap_active && replay_held) ||
      (cap_active && decide_lock);
  wire cap_last = cap_in && seq_last && !cap_stop;
  wire cap_wait = held_valid && !held_decided && !decide_now;
  wire cap_release = cap_active && cap_done && !cap_wait && !cap_stop;
  wire cap_end = (cap_last && !cap_wait) || cap_release;
  wire cap_req_any = cap_lock_req || cap_rpl_req || lock_cap || replay_cap;
  wire [IDX_W-1:0] cap_total = cap_release ? cap_count : cap_index + IDX_ONE;

  // Timing recovery shows the loss of lock of the sector before until this
  // sector's first beat reaches it, so tr_lol counts only after that.
  wire cap_tr_lol = tr_lol && cap_tr_own && !cap_start_now;
  wire cap_lock_lost_now = (cap_lol && !cap_start_now) || cap_tr_lol || !tr_lock;

  // Span records come a few clocks after the last beat, to the capture while
  // it waits and to the held sector after that.
  wire rec_cap = flt_rec_done && cap_active && cap_done && (flt_rec_tag == cap_tag);
  wire rec_held = flt_rec_done && held_valid && !held_decided && (flt_rec_tag == held_tag);

  // TAIL
  // A sector that starts while the tail of the sector before is written
  // starts in the slot the tail has reached, and both share those beats.
  wire tail_on;
  wire [IDX_W-1:0] tail_beats;
  wire [SLOT_W-1:0] cap_slot_now = cap_start_now ? (tail_on ? capt_slot : {SLOT_W{1'b0}}) : cap_start_slot;
  wire [IDX_W-1:0] cap_limit_now = cap_start_now ? BUF_BEATS - {{(IDX_W - SLOT_W) {1'b0}}, cap_slot_now} : cap_limit;
  wire [IDX_W-1:0] cap_room = cap_limit_now - cap_index - IDX_ONE;

  crb_frc_buf_tail #(
      .IDX_W(IDX_W),
      .TAIL_W(TAIL_W),
      .SLOT_W(SLOT_W),
      .WORD_BEATS(CRB_RAM_BEATS_PER_WORD)
  ) u_tail (
      .clk(clk),
      .rst_n(rst_n),
      .regs_capt_tail(regs_capt_tail),
      .cap_beat(capt_beat),
      .cap_last(cap_last),
      .cap_room(cap_room),
      .cap_stop(cap_stop),
      .cap_stop_write(cap_stop_write),
      .cap_done(cap_done),
      .str_slot(capt_slot),
      .tail_on(tail_on),
      .tail_beats(tail_beats),
      .str_beat(capt_write),
      .str_last(capt_last),
      .str_kill(capt_kill)
  );

  // Any write that opens the held sector's first word overwrites it
  wire held_overwrite = held_valid && capt_write && capt_open_word && (capt_open_addr == held_start);

  assign capt_beat = cap_in && !cap_stop;
  assign capt_first = cap_start_now && !tail_on;
  assign capt_start_addr = cap_next;

  // SLEW BEAT
  // The first beat sampled with the word of the slew end is on frc_sb a
  // fixed delay after tr_slew_done, the same delay as its live phase.
  wire [IDX_W-1:0] cap_slew_now = cap_start_now ? {IDX_W{1'b0}} : cap_slew;
  wire [LIVE_W-1:0] cap_slew_live_now = cap_start_now ? seq_live : cap_slew_live;
  wire slew_hit = slew_pipe[SLEW_DELAY-1] && capt_beat && !(cap_slew_seen && !cap_start_now);

  assign capt_slew = slew_hit;

  // FREQUENCY SEED
  wire seed_hit;
  wire seed_late;

  crb_frc_buf_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .live_first(live_first),
      .cap_start_now(cap_start_now),
      .cap_stop(cap_stop),
      .cap_end(cap_end),
      .cap_active(cap_active),
      .held_valid(held_valid),
      .tr_seed_take(tr_seed_take),
      .seed_hit(seed_hit),
      .seed_late(seed_late)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slew_pipe <= {SLEW_DELAY{1'b0}};
    end else begin
      slew_pipe <= {slew_pipe[SLEW_DELAY-2:0], tr_slew_done};
    end
  end

  // PASS
  // A pass that is pre-empted before its first beat still sends one beat
  // with start and end, so that every pass posts exactly one status.
  wire pass_go = rpl_pend && !rpl_run && !rpl_wait && held_valid && held_locked && !cap_active &&
      !tail_on && seq_drained && seq_gap_met && !read_gate && !regs_commit_pending && !cmd_cancel;
  wire pass_preempt = rpl_run && read_gate;
  wire pass_out = rpl_run && itp_valid;
  wire pass_sos = pass_out && itp_sos;
  wire pass_started = pass_stream || pass_sos;
  wire pass_empty_close = pass_preempt && !pass_started;
  wire pass_framed_now = pass_framed || dec_pass_last;
  wire pass_end = pass_out && itp_eos && !pass_preempt;
  wire pass_cut = pass_preempt && !pass_framed_now;
  wire pass_finish = pass_end || (pass_preempt && pass_framed_now);
  wire pass_retimed_pick = (regs_alt_tr_mode == CRB_TR_MODE_RETIMED) ||
      ((regs_alt_tr_mode == CRB_TR_MODE_AUTO) && held_lock_lost);

  assign rpl_beat  = pass_out || pass_empty_close;
  assign rpl_sos   = pass_sos || pass_empty_close;
  assign rpl_eos   = rpl_beat && (itp_eos || pass_preempt);
  assign rpl_busy  = rpl_run;
  assign rpl_blank = pass_empty_close;
  assign rpl_tag   = held_tag;

  // STATUS OF A REPLAY PASS
  wire verdict = sync_done && sync_replay && rpl_wait;
  wire verdict_done = verdict && !sync_abort;

  // Auto-release frees the buffer once the pass is complete. A pass that was
  // pre-empted is complete only when its status says so.
  wire held_unlock = regs_auto_release && (pass_finish || (verdict_done && pass_preempted));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_active <= 1'b0;
      cap_done <= 1'b0;
      cap_tag <= {CRB_TAG_W{1'b0}};
      cap_start <= {ADDR_W{1'b0}};
      cap_start_slot <= {SLOT_W{1'b0}};
      cap_limit <= BUF_BEATS;
      cap_count <= {IDX_W{1'b0}};
      cap_tail <= {IDX_W{1'b0}};
      cap_lock_req <= 1'b0;
      cap_rpl_req <= 1'b0;
      cap_lol <= 1'b0;
      cap_tr_own <= 1'b0;
      cap_lock_lost <= 1'b0;
      cap_slew_seen <= 1'b0;
      cap_slew <= {IDX_W{1'b0}};
      cap_slew_live <= {LIVE_W{1'b0}};
      cap_seed <= {FREQ_W{1'b0}};
      cap_seed_valid <= 1'b0;
      cap_next <= {ADDR_W{1'b0}};
      cap_span_first <= {SPAN_BUS_W{1'b0}};
      cap_span_last <= {SPAN_BUS_W{1'b0}};
      cap_span_valid <= {CRB_SPANS{1'b0}};
      held_valid <= 1'b0;
      held_locked <= 1'b0;
      held_decided <= 1'b0;
      buf_invalid <= 1'b0;
      held_tag <= {CRB_TAG_W{1'b0}};
      held_start <= {ADDR_W{1'b0}};
      held_start_slot <= {SLOT_W{1'b0}};
      held_count <= {IDX_W{1'b0}};
      held_tail <= {IDX_W{1'b0}};
      held_slew <= {IDX_W{1'b0}};
      held_slew_live <= {LIVE_W{1'b0}};
      held_seed <= {FREQ_W{1'b0}};
      held_seed_valid <= 1'b0;
      held_lock_lost <= 1'b0;
      held_span_first <= {SPAN_BUS_W{1'b0}};
      held_span_last <= {SPAN_BUS_W{1'b0}};
      held_span_valid <= {CRB_SPANS{1'b0}};
      held_span_overflow <= 1'b0;
      rpl_pend <= 1'b0;
      rpl_run <= 1'b0;
      rpl_wait <= 1'b0;
      pass_stream <= 1'b0;
      pass_preempted <= 1'b0;
      pass_framed <= 1'b0;
      pass_stop <= 1'b0;
      frc_pass_start <= 1'b0;
      frc_pass_retimed <= 1'b0;
      frc_pass_abort <= 1'b0;
      frc_preempt <= 1'b0;
    end else begin
      // Capture in progress
      if (cap_start_now) begin
        cap_active <= 1'b1;
        cap_done <= 1'b0;
        cap_tag <= seq_tag;
        cap_start <= capt_open_addr;
        cap_start_slot <= cap_slot_now;
        cap_limit <= cap_limit_now;
        cap_tail <= {IDX_W{1'b0}};
        cap_lock_req <= 1'b0;
        cap_rpl_req <= 1'b0;
        cap_lol <= 1'b0;
        cap_tr_own <= 1'b0;
        cap_slew_seen <= 1'b0;
        cap_slew <= {IDX_W{1'b0}};
        cap_slew_live <= seq_live;
        cap_seed <= {FREQ_W{1'b0}};
        cap_seed_valid <= 1'b0;
        cap_span_first <= {SPAN_BUS_W{1'b0}};
        cap_span_last <= {SPAN_BUS_W{1'b0}};
        cap_span_valid <= {CRB_SPANS{1'b0}};
        buf_invalid <= 1'b0;
      end
      if (sfe_first && cap_active) begin
        cap_tr_own <= 1'b1;
      end
      if (capt_beat) begin
        cap_count <= cap_index + IDX_ONE;
        if (cap_tr_lol) begin
          cap_lol <= 1'b1;
        end
      end
      // A waiting capture discarded with no beat written in that clock
      // drops its open word, so the next capture starts in that word.
      if (capt_write) begin
        cap_next <= capt_open_addr + ADDR_ONE;
      end else if (cap_stop && cap_done) begin
        cap_next <= capt_open_addr;
      end
      if (slew_hit) begin
        cap_slew_seen <= 1'b1;
        cap_slew <= cap_index;
        cap_slew_live <= seq_live;
      end
      if (seed_hit) begin
        cap_seed <= tr_freq;
        cap_seed_valid <= 1'b1;
      end
      if (cap_last) begin
        cap_done <= 1'b1;
        cap_lock_lost <= cap_lock_lost_now;
        cap_tail <= tail_beats;
      end
      if (rec_cap) begin
        cap_span_first <= flt_rec_first;
        cap_span_last  <= flt_rec_last;
        cap_span_valid <= flt_rec_valid;
      end
      if (lock_cap || replay_cap) begin
        cap_lock_req <= 1'b1;
      end
      if (replay_cap) begin
        cap_rpl_req <= 1'b1;
      end
      if (release_ok) begin
        cap_lock_req <= 1'b0;
      end
      if (cmd_cancel) begin
        cap_rpl_req <= 1'b0;
      end
      if (cap_stop || cap_end) begin
        cap_active   <= 1'b0;
        cap_done     <= 1'b0;
        cap_lock_req <= 1'b0;
        cap_rpl_req  <= 1'b0;
      end

      // Held sector
      if (held_overwrite) begin
        held_valid  <= 1'b0;
        held_locked <= 1'b0;
      end
      if (release_ok || held_unlock) begin
        held_locked <= 1'b0;
      end
      if (held_lock_now) begin
        held_locked <= 1'b1;
      end
      if (rec_held) begin
        held_span_first <= flt_rec_first;
        held_span_last  <= flt_rec_last;
        held_span_valid <= flt_rec_valid;
      end
      if (decide_now) begin
        held_decided <= 1'b1;
        held_lock_lost <= held_lock_lost || flt_lock_lost;
        held_span_overflow <= flt_span_overflow;
      end
      // A late take for the held capture yields to a newer capture ending now
      if (seed_late) begin
        held_seed <= tr_freq;
        held_seed_valid <= 1'b1;
      end
      if (cap_end) begin
        held_valid <= 1'b1;
        held_locked <= (cap_lock_req && !release_ok) || lock_cap || replay_cap;
        held_decided <= 1'b0;
        held_tag <= cap_start_now ? seq_tag : cap_tag;
        held_start <= cap_start_now ? capt_open_addr : cap_start;
        held_start_slot <= cap_slot_now;
        held_count <= cap_total;
        held_tail <= cap_last ? tail_beats : cap_tail;
        held_slew <= slew_hit ? cap_index : cap_slew_now;
        held_slew_live <= slew_hit ? seq_live : cap_slew_live_now;
        held_seed <= seed_hit ? tr_freq : cap_start_now ? {FREQ_W{1'b0}} : cap_seed;
        held_seed_valid <= seed_hit || (cap_seed_valid && !cap_start_now);
        held_lock_lost <= cap_release ? cap_lock_lost : cap_lock_lost_now;
        held_span_first <= !cap_release ? {SPAN_BUS_W{1'b0}} : rec_cap ? flt_rec_first : cap_span_first;
        held_span_last <= !cap_release ? {SPAN_BUS_W{1'b0}} : rec_cap ? flt_rec_last : cap_span_last;
        held_span_valid <= !cap_release ? {CRB_SPANS{1'b0}} : rec_cap ? flt_rec_valid : cap_span_valid;
        held_span_overflow <= 1'b0;
      end
      if (cap_overflow) begin
        held_valid  <= 1'b0;
        held_locked <= 1'b0;
        buf_invalid <= 1'b1;
      end

      // Replay request
      if (replay_held || decide_retry || (cap_end && (cap_rpl_req || replay_cap))) begin
        rpl_pend <= 1'b1;
      end
      if (cmd_cancel && !rpl_wait) begin
        rpl_pend <= 1'b0;
      end
      if (pass_go) begin
        rpl_pend <= 1'b0;
        rpl_run <= 1'b1;
        pass_stream <= 1'b0;
        pass_preempted <= 1'b0;
        pass_framed <= 1'b0;
        frc_pass_retimed <= pass_retimed_pick;
      end
      if (pass_sos) begin
        pass_stream <= 1'b1;
      end
      if (rpl_run && dec_pass_last) begin
        pass_framed <= 1'b1;
      end
      if (pass_cut) begin
        pass_preempted <= 1'b1;
      end
      if (pass_preempt || pass_end) begin
        rpl_run  <= 1'b0;
        rpl_wait <= 1'b1;
      end
      if (verdict) begin
        rpl_wait <= 1'b0;
      end

      // A pass cut short is running until its status says whether it was
      // complete, and its request is pending again only if it was not.
      if (verdict && sync_abort) begin
        rpl_pend <= 1'b1;
      end

      // Pulses
      frc_pass_start <= pass_go;
      frc_pass_abort <= pass_preempt;
      frc_preempt <= pass_preempt;
      pass_stop <= pass_preempt || pass_end;
    end
  end

  // PASS INTERFACE
  assign read_start = frc_pass_start;
  assign read_stop = pass_stop;
  assign read_start_addr = held_start;
  assign read_start_slot = held_start_slot;
  assign read_beats = frc_pass_retimed ? held_count + held_tail : held_count;

  // BUFFER STATUS
  always @(*) begin
    frc_buf_err = {CRB_BUF_ERR_W{1'b0}};
    frc_buf_err[CRB_BUF_ERR_TAG] = replay_bad_tag || lock_bad_tag;
    frc_buf_err[CRB_BUF_ERR_BUSY] = replay_busy || release_busy;
    frc_buf_err[CRB_BUF_ERR_OVERFLOW] = cap_overflow;
    frc_buf_err[CRB_BUF_ERR_CANCELLED] = cap_stop && cap_req_any;
  end

  always @(*) begin
    if (rpl_run) begin
      frc_buf_state = CRB_BUF_REPLAYING;
    end else if (cap_active) begin
      frc_buf_state = CRB_BUF_CAPTURING;
    end else if (held_valid && held_locked) begin
      frc_buf_state = CRB_BUF_LOCKED;
    end else if (held_valid) begin
      frc_buf_state = CRB_BUF_HELD;
    end else if (buf_invalid) begin
      frc_buf_state = CRB_BUF_INVALID;
    end else begin
      frc_buf_state = CRB_BUF_EMPTY;
    end
  end

  reg [CRB_SPAN_COUNT_W-1:0] span_count;
  integer span;

  always @(*) begin
    span_count = {CRB_SPAN_COUNT_W{1'b0}};
    for (span = 0; span < CRB_SPANS; span = span + 1) begin
      span_count = span_count + {{(CRB_SPAN_COUNT_W - 1) {1'b0}}, held_valid && held_span_valid[span]};
    end
  end

  assign frc_replaying = rpl_run;
  assign frc_replay_done = verdict_done;
  assign frc_tag_skip = held_valid && held_locked;
  assign frc_skip_tag = held_tag;
  assign frc_replay_pending = rpl_pend || cap_rpl_req;
  assign frc_buf_tag = cap_active ? cap_tag : held_tag;
  assign frc_sect_retimed = sync_replay && frc_pass_retimed;
  assign frc_sect_beats = held_count;
  assign frc_slew_beat = held_slew;
  assign frc_slew_live = held_slew_live;
  assign frc_freq_seed = held_seed;
  assign frc_freq_seed_valid = held_seed_valid;
  assign frc_span_first = held_span_first;
  assign frc_span_last = held_span_last;
  assign frc_span_valid = held_span_valid;
  assign frc_capt_lock_lost = held_valid && held_lock_lost;
  assign frc_capt_span_overflow = held_valid && held_span_overflow;
  assign frc_span_count = span_count;

endmodule
