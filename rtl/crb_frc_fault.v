// Fault detectors with loop freeze, beat erasure, sector fault status and defect spans.
module crb_frc_fault (
    clk,
    rst_n,
    regs_flt_sat,
    regs_flt_ta,
    regs_alt_flt_ta,
    regs_flt_drop,
    regs_flt_mask,
    regs_flt_holdoff,
    regs_flt_span_merge,
    regs_flt_ta_comp,
    regs_alt_flt_ta_comp,
    regs_alt_span,
    frc_sb,
    frc_rpl_span,
    frc_rpl_blank,
    frc_adc_data,
    frc_rpl_fullscale,
    sfe_sb,
    sfe_fullscale,
    sfe_envelope,
    sfe_baseline,
    tr_lock,
    tr_lol,
    sync_done,
    frc_beat_fault,
    frc_lol_erase,
    frc_freeze,
    frc_estimate_freeze,
    frc_ta_beat,
    frc_ta_mode,
    frc_fault_kinds,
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
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  // Register fields
  localparam SAT_COUNT_W = 8;
  localparam SAT_WINDOW_LSB = 8;
  localparam SAT_WINDOW_W = 8;
  localparam TA_W = CRB_FE_BASE_W;
  localparam TA_CLEAR_LSB = 16;
  localparam DROP_W = CRB_FE_ENV_W;
  localparam DROP_TIME_LSB = 16;
  localparam DROP_TIME_W = 8;
  localparam MASK_STRIDE = 8;
  localparam SPAN_FREEZE_LSB = CRB_ALT_SPAN_FREEZE_LSB;
  localparam [CRB_ADC_W-1:0] ADC_MIN_CODE = CRB_ADC_MIN[CRB_ADC_W-1:0];
  localparam [CRB_ADC_W-1:0] ADC_MAX_CODE = CRB_ADC_MAX[CRB_ADC_W-1:0];

  // Counters and queue
  localparam FULL_W = 4;  // full-scale codes of one beat
  localparam SAT_CNT_W = SAT_COUNT_W + 1;  // saturates above any count
  localparam [SAT_CNT_W-1:0] SAT_CNT_MAX = {SAT_CNT_W{1'b1}};
  localparam [SAT_WINDOW_W-1:0] WINDOW_ONE = 1;
  localparam [DROP_TIME_W-1:0] RUN_ONE = 1;
  localparam [DROP_TIME_W-1:0] RUN_MAX = {DROP_TIME_W{1'b1}};
  localparam [CRB_FLT_HOLDOFF_W-1:0] HOLD_ONE = 1;
  localparam TAIL_W = 5;
  localparam [TAIL_W-1:0] TAIL_ONE = 1;
  localparam [TAIL_W-1:0] TAIL_START = CRB_TR_LOL_TAIL;
  localparam QUEUE_W = 4;  // up to 11 one-beat sectors lie between here and sync_done
  localparam QUEUE_DEPTH = 1 << QUEUE_W;
  localparam [QUEUE_W-1:0] QUEUE_ONE = 1;
  localparam ENTRY_W = 6;
  localparam ENTRY_OVERFLOW = 3;
  localparam ENTRY_LOL = 4;
  localparam ENTRY_LOCK_LOST = 5;

  input wire clk;
  input wire rst_n;
  input wire [CRB_FLT_SAT_W-1:0] regs_flt_sat;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_ta;
  input wire [CRB_FLT_REG_W-1:0] regs_alt_flt_ta;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_drop;
  input wire [CRB_FLT_REG_W-1:0] regs_flt_mask;
  input wire [CRB_FLT_HOLDOFF_W-1:0] regs_flt_holdoff;
  input wire [CRB_FLT_MERGE_W-1:0] regs_flt_span_merge;
  input wire regs_flt_ta_comp;
  input wire regs_alt_flt_ta_comp;
  input wire [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  input wire [CRB_SB_W-1:0] frc_sb;  // beat entering the front end
  input wire frc_rpl_span;  // replay beat inside a recorded span, with frc_sb
  input wire frc_rpl_blank;  // zero-code close of a pass cut before its first beat, with frc_sb
  input wire [CRB_ADC_BUS_W-1:0] frc_adc_data;  // live codes, with frc_sb
  input wire [CRB_LANES-1:0] frc_rpl_fullscale;  // replay flags, with frc_sb
  // The front end's sideband and full-scale flags are rebuilt here from the
  // beat that enters it, and the bound checker compares the two.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_SB_W-1:0] sfe_sb;
  input wire [CRB_LANES-1:0] sfe_fullscale;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CRB_FE_ENV_W-1:0] sfe_envelope;
  input wire [CRB_FE_BASE_W-1:0] sfe_baseline;
  input wire tr_lock;
  input wire tr_lol;
  input wire sync_done;
  output wire frc_beat_fault;
  output wire frc_lol_erase;  // declaration, aligned with its beat at the main detector input
  output reg [CRB_FREEZE_W-1:0] frc_freeze;
  output reg frc_estimate_freeze;  // timing freeze of the same beat for the frequency estimate
  output reg frc_ta_beat;
  output reg frc_ta_mode;
  output wire [CRB_FAULT_KINDS_W-1:0] frc_fault_kinds;
  output wire frc_span_overflow;
  output wire frc_sect_lock_lost;
  output wire frc_rec_done;
  output wire [CRB_TAG_W-1:0] frc_rec_tag;
  output wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_first;
  output wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_rec_last;
  output wire [CRB_SPANS-1:0] frc_rec_valid;
  output wire [CRB_SPANS*CRB_SPAN_KINDS_W-1:0] frc_rec_kinds;
  output wire [CRB_SPAN_COUNT_W-1:0] frc_rec_count;
  output wire frc_rec_overflow;

  integer lane;

  // The measures arrive late in the clock, so their compares are reduced
  // as a tree of less and equal pairs instead of a carry chain.
  localparam CMP_W = TA_W;  // equals DROP_W

  function lower;  // a < b, unsigned
    input [CMP_W-1:0] a;
    input [CMP_W-1:0] b;
    reg [CMP_W-1:0] less;
    reg [CMP_W-1:0] same;
    integer step;
    integer bit_index;
    begin
      less = ~a & b;
      same = ~(a ^ b);
      for (step = 1; step < CMP_W; step = step * 2) begin
        for (bit_index = 0; bit_index + step < CMP_W; bit_index = bit_index + 2 * step) begin
          less[bit_index] = less[bit_index+step] | (same[bit_index+step] & less[bit_index]);
          same[bit_index] = same[bit_index+step] & same[bit_index];
        end
      end
      lower = less[0];
    end
  endfunction

  // SETTINGS
  // The detectors read a copy of their settings taken one clock after the
  // active set, which keeps the register ports off the erasure path to
  // frc_beat_fault. No beat sees the delay. A commit is applied only on a
  // drained clock, and the first beat sampled in that clock arrives here
  // four clocks later (two in the sequencer, two in the front end), when
  // the copy has held the new value for two clocks, and saturation judges
  // it a clock before that. A replay pass never starts in the clock of a
  // commit, and its beats take longer still.
  reg [CRB_FLT_SAT_W-1:0] frc_cfg_sat_q;
  // Only the defined fields of these registers are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CRB_FLT_REG_W-1:0] frc_cfg_ta_q;
  reg [CRB_FLT_REG_W-1:0] frc_cfg_alt_ta_q;
  reg [CRB_FLT_REG_W-1:0] frc_cfg_drop_q;
  reg [CRB_FLT_REG_W-1:0] frc_cfg_mask_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [CRB_FLT_HOLDOFF_W-1:0] frc_cfg_holdoff_q;
  reg [CRB_FLT_MERGE_W-1:0] frc_cfg_merge_q;
  reg frc_cfg_ta_comp_q;
  reg frc_cfg_alt_ta_comp_q;
  reg [CRB_ALT_SPAN_W-1:0] frc_cfg_alt_span_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_cfg_sat_q <= CRB_DEF_FLT_SAT;
      frc_cfg_ta_q <= CRB_DEF_FLT_TA;
      frc_cfg_alt_ta_q <= CRB_DEF_FLT_TA;
      frc_cfg_drop_q <= CRB_DEF_FLT_DROP;
      frc_cfg_mask_q <= CRB_DEF_FLT_MASK;
      frc_cfg_holdoff_q <= CRB_DEF_FLT_HOLDOFF;
      frc_cfg_merge_q <= CRB_DEF_FLT_SPAN_MERGE;
      frc_cfg_ta_comp_q <= CRB_DEF_FLT_TA_COMP;
      frc_cfg_alt_ta_comp_q <= CRB_DEF_FLT_TA_COMP;
      frc_cfg_alt_span_q <= CRB_DEF_ALT_SPAN;
    end else begin
      frc_cfg_sat_q <= regs_flt_sat;
      frc_cfg_ta_q <= regs_flt_ta;
      frc_cfg_alt_ta_q <= regs_alt_flt_ta;
      frc_cfg_drop_q <= regs_flt_drop;
      frc_cfg_mask_q <= regs_flt_mask;
      frc_cfg_holdoff_q <= regs_flt_holdoff;
      frc_cfg_merge_q <= regs_flt_span_merge;
      frc_cfg_ta_comp_q <= regs_flt_ta_comp;
      frc_cfg_alt_ta_comp_q <= regs_alt_flt_ta_comp;
      frc_cfg_alt_span_q <= regs_alt_span;
    end
  end

  // FRONT-END STAGES
  // The sideband and full-scale flags follow the beat through copies of the
  // two front-end stages, so the erasure of a beat needs only its envelope,
  // baseline and tr_lol in the clock it leaves the front end. Saturation is
  // judged one stage early from the copies and its result registered.
  reg [ CRB_SB_W-1:0] frc_flt_sb_s1;
  reg [ CRB_SB_W-1:0] frc_flt_sb_s2;  // equals sfe_sb
  reg [CRB_LANES-1:0] frc_flt_full_s1;  // flags of the beat on frc_flt_sb_s1
  reg [CRB_LANES-1:0] frc_flt_entry_full;

  always @(*) begin
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin
      frc_flt_entry_full[lane] = frc_sb[CRB_SB_REPLAY] ? frc_rpl_fullscale[lane] :
          (frc_adc_data[lane*CRB_ADC_W+:CRB_ADC_W] == ADC_MIN_CODE) ||
          (frc_adc_data[lane*CRB_ADC_W+:CRB_ADC_W] == ADC_MAX_CODE);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_flt_sb_s1   <= {CRB_SB_W{1'b0}};
      frc_flt_sb_s2   <= {CRB_SB_W{1'b0}};
      frc_flt_full_s1 <= {CRB_LANES{1'b0}};
    end else begin
      frc_flt_sb_s1   <= frc_sb;
      frc_flt_sb_s2   <= frc_flt_sb_s1;
      frc_flt_full_s1 <= frc_flt_entry_full;
    end
  end

  // BEAT AT THE FRONT-END OUTPUT
  wire frc_flt_valid = frc_flt_sb_s2[CRB_SB_VALID];
  wire frc_flt_sos = frc_flt_valid & frc_flt_sb_s2[CRB_SB_SOS];
  wire frc_flt_eos = frc_flt_valid & frc_flt_sb_s2[CRB_SB_EOS];
  wire frc_flt_replay = frc_flt_sb_s2[CRB_SB_REPLAY];
  wire frc_flt_entry_sos = frc_sb[CRB_SB_VALID] & frc_sb[CRB_SB_SOS];

  // Beat one stage ahead
  wire frc_pre_valid = frc_flt_sb_s1[CRB_SB_VALID];
  wire frc_pre_sos = frc_pre_valid & frc_flt_sb_s1[CRB_SB_SOS];

  // REPLAY SPAN AND BLANK FLAGS
  // The flags enter with the beat at the front-end input and are delayed
  // here by the front-end latency to meet the beat's measures. No detector
  // judges a blank beat, because its measures come from no captured code.
  reg [CRB_SFE_LATENCY-1:0] frc_flt_span_line;
  reg [CRB_SFE_LATENCY-1:0] frc_flt_blank_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_flt_span_line  <= {CRB_SFE_LATENCY{1'b0}};
      frc_flt_blank_line <= {CRB_SFE_LATENCY{1'b0}};
    end else begin
      frc_flt_span_line <= {
        frc_flt_span_line[CRB_SFE_LATENCY-2:0], frc_rpl_span & frc_sb[CRB_SB_VALID]
      };
      frc_flt_blank_line <= {
        frc_flt_blank_line[CRB_SFE_LATENCY-2:0], frc_rpl_blank & frc_sb[CRB_SB_VALID]
      };
    end
  end

  wire frc_flt_judge = frc_flt_valid & ~frc_flt_blank_line[CRB_SFE_LATENCY-1];
  wire frc_pre_judge = frc_pre_valid & ~frc_flt_blank_line[CRB_SFE_LATENCY-2];
  wire frc_flt_span_en = frc_cfg_alt_span_q[CRB_ALT_SPAN_EN];
  wire frc_flt_span = frc_flt_judge & frc_flt_replay & frc_flt_span_en &
      frc_flt_span_line[CRB_SFE_LATENCY-1];

  // SATURATION
  wire [SAT_COUNT_W-1:0] frc_sat_need = frc_cfg_sat_q[SAT_COUNT_W-1:0];
  wire [SAT_WINDOW_W-1:0] frc_sat_window = frc_cfg_sat_q[SAT_WINDOW_LSB+:SAT_WINDOW_W];
  wire [SAT_WINDOW_W-1:0] frc_sat_window_last = (frc_sat_window == {SAT_WINDOW_W{1'b0}}) ?
      {SAT_WINDOW_W{1'b0}} : frc_sat_window - WINDOW_ONE;

  reg [SAT_WINDOW_W-1:0] frc_sat_pos_q;  // window position of the last beat
  reg [SAT_CNT_W-1:0] frc_sat_cnt_q;  // full-scale codes so far in the window
  reg frc_sat_reached_q;  // this window has reached the count
  reg frc_sat_prev_q;  // the window before this one reached the count
  reg [FULL_W-1:0] frc_sat_full;

  always @(*) begin
    frc_sat_full = {FULL_W{1'b0}};
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin
      frc_sat_full = frc_sat_full + {{(FULL_W - 1) {1'b0}}, frc_flt_full_s1[lane]};
    end
  end

  wire frc_sat_window_end = frc_sat_pos_q >= frc_sat_window_last;
  wire frc_sat_new_window = frc_pre_sos | frc_sat_window_end;
  wire [SAT_WINDOW_W-1:0] frc_sat_pos = frc_sat_new_window ? {SAT_WINDOW_W{1'b0}} : frc_sat_pos_q + WINDOW_ONE;
  wire [SAT_CNT_W-1:0] frc_sat_cnt_base = frc_sat_new_window ? {SAT_CNT_W{1'b0}} : frc_sat_cnt_q;
  wire [SAT_CNT_W:0] frc_sat_cnt_sum = {1'b0, frc_sat_cnt_base} + {{(SAT_CNT_W + 1 - FULL_W) {1'b0}}, frc_sat_full};
  wire [SAT_CNT_W-1:0] frc_sat_cnt = frc_sat_cnt_sum[SAT_CNT_W] ? SAT_CNT_MAX : frc_sat_cnt_sum[SAT_CNT_W-1:0];

  wire frc_sat_need_on = frc_sat_need != {SAT_COUNT_W{1'b0}};
  wire frc_sat_met_q = frc_sat_cnt_q >= {1'b0, frc_sat_need};
  wire [SAT_COUNT_W-1:0] frc_sat_short_q = frc_sat_need - frc_sat_cnt_q[SAT_COUNT_W-1:0];
  wire [SAT_COUNT_W-1:0] frc_sat_full_ext = {{(SAT_COUNT_W - FULL_W) {1'b0}}, frc_sat_full};
  wire frc_sat_reached_fresh = frc_sat_need_on & (frc_sat_full_ext >= frc_sat_need);
  wire frc_sat_reached_open = frc_sat_need_on & (frc_sat_met_q | (frc_sat_full_ext >= frc_sat_short_q));
  wire frc_sat_reached = frc_sat_new_window ? frc_sat_reached_fresh : frc_sat_reached_open;
  wire frc_sat_prev = frc_pre_sos ? 1'b0 : frc_sat_new_window ? frc_sat_reached_q : frc_sat_prev_q;
  wire frc_sat_active_pre = frc_pre_judge & (frc_sat_reached | frc_sat_prev);
  reg frc_sat_active;  // saturation of the beat at the front-end output

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_sat_pos_q <= {SAT_WINDOW_W{1'b0}};
      frc_sat_cnt_q <= {SAT_CNT_W{1'b0}};
      frc_sat_reached_q <= 1'b0;
      frc_sat_prev_q <= 1'b0;
    end else if (frc_pre_valid) begin
      frc_sat_pos_q <= frc_sat_pos;
      frc_sat_cnt_q <= frc_sat_cnt;
      frc_sat_reached_q <= frc_sat_reached;
      frc_sat_prev_q <= frc_sat_prev;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_sat_active <= 1'b0;
    end else begin
      frc_sat_active <= frc_sat_active_pre;
    end
  end

  // THERMAL ASPERITY
  wire [TA_W-1:0] frc_ta_set = frc_flt_replay ? frc_cfg_alt_ta_q[TA_W-1:0] : frc_cfg_ta_q[TA_W-1:0];
  wire [TA_W-1:0] frc_ta_clear = frc_flt_replay ? frc_cfg_alt_ta_q[TA_CLEAR_LSB+:TA_W] :
      frc_cfg_ta_q[TA_CLEAR_LSB+:TA_W];

  // Inverting the sign bits compares the signed baseline as unsigned.
  wire [TA_W-1:0] frc_ta_base_u = {~sfe_baseline[TA_W-1], sfe_baseline[TA_W-2:0]};
  wire [TA_W-1:0] frc_ta_set_u = {~frc_ta_set[TA_W-1], frc_ta_set[TA_W-2:0]};
  wire [TA_W-1:0] frc_ta_clear_u = {~frc_ta_clear[TA_W-1], frc_ta_clear[TA_W-2:0]};
  wire frc_ta_above = lower(frc_ta_set_u, frc_ta_base_u);
  wire frc_ta_below = lower(frc_ta_base_u, frc_ta_clear_u);

  reg frc_ta_q;  // asperity state after the last beat

  wire frc_ta_prev = frc_ta_q & ~frc_flt_sos;
  wire frc_ta_active = frc_flt_judge & (frc_ta_prev ? ~frc_ta_below : frc_ta_above);
  wire frc_ta_raise = frc_ta_active & ~frc_ta_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_ta_q <= 1'b0;
    end else if (frc_flt_valid) begin
      frc_ta_q <= frc_ta_active;
    end
  end

  // DROPOUT
  wire [DROP_W-1:0] frc_drop_level = frc_cfg_drop_q[DROP_W-1:0];
  wire [DROP_TIME_W-1:0] frc_drop_time = frc_cfg_drop_q[DROP_TIME_LSB+:DROP_TIME_W];
  wire [DROP_TIME_W-1:0] frc_drop_need = (frc_drop_time == {DROP_TIME_W{1'b0}}) ? RUN_ONE : frc_drop_time;
  wire frc_drop_low = lower(sfe_envelope, frc_drop_level);

  reg [DROP_TIME_W-1:0] frc_drop_run_q;  // low beats in a row up to the last beat

  wire [DROP_TIME_W-1:0] frc_drop_run_base = frc_flt_sos ? {DROP_TIME_W{1'b0}} : frc_drop_run_q;
  wire [DROP_TIME_W-1:0] frc_drop_run = !frc_drop_low ? {DROP_TIME_W{1'b0}} :
      (frc_drop_run_base == RUN_MAX) ? RUN_MAX : frc_drop_run_base + RUN_ONE;

  // A low beat extends the run by one, so whether it reaches the time is
  // known from the registers before its envelope compare is done.
  wire [DROP_TIME_W-1:0] frc_drop_run_more_q = (frc_drop_run_q == RUN_MAX) ? RUN_MAX : frc_drop_run_q + RUN_ONE;
  wire frc_drop_due = frc_flt_sos ? (RUN_ONE >= frc_drop_need) : (frc_drop_run_more_q >= frc_drop_need);
  wire frc_drop_active = frc_flt_judge & frc_drop_low & frc_drop_due;
  wire frc_drop_prev = frc_flt_valid & (frc_drop_run_base >= frc_drop_need);
  wire frc_drop_raise = frc_drop_active & ~frc_drop_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_drop_run_q <= {DROP_TIME_W{1'b0}};
    end else if (frc_flt_valid) begin
      frc_drop_run_q <= frc_drop_run;
    end
  end

  // LOSS OF LOCK
  // Timing recovery restarts tr_lol and tr_lock on the first beat of a
  // sector at this stage, so in that clock both still describe the sector
  // before. The sector's lock record stays open until the next sector starts
  // or CRB_TR_LOL_TAIL clocks after its last beat, because the loop judges
  // its last beats that much later.
  reg frc_lol_seen_q;  // loss of lock in the open sector so far
  reg frc_lol_open_q;
  reg [TAIL_W-1:0] frc_lol_tail_q;  // clocks left after the last beat

  wire frc_lol_active = frc_flt_judge & ~frc_flt_sos & tr_lol;
  wire frc_lol_seen = frc_lol_seen_q | tr_lol;
  wire frc_lol_close = frc_lol_open_q & (frc_flt_sos | (frc_lol_tail_q == TAIL_ONE));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_lol_seen_q <= 1'b0;
      frc_lol_open_q <= 1'b0;
      frc_lol_tail_q <= {TAIL_W{1'b0}};
    end else begin
      frc_lol_seen_q <= frc_flt_sos ? 1'b0 : frc_lol_seen;
      frc_lol_open_q <= frc_flt_sos | (frc_lol_open_q & ~frc_lol_close);
      if (frc_flt_eos) begin
        frc_lol_tail_q <= TAIL_START;
      end else if (frc_flt_sos) begin
        frc_lol_tail_q <= {TAIL_W{1'b0}};
      end else if (frc_lol_tail_q != {TAIL_W{1'b0}}) begin
        frc_lol_tail_q <= frc_lol_tail_q - TAIL_ONE;
      end
    end
  end

  // ERASURE AND FREEZE
  wire [CRB_FAULT_KINDS_W-1:0] frc_flt_active = {
    frc_lol_active, frc_drop_active, frc_ta_active, frc_sat_active
  };
  reg [CRB_FAULT_KINDS_W-1:0] frc_flt_erase;
  reg [CRB_FREEZE_W-1:0] frc_flt_cause;
  integer kind;

  always @(*) begin
    frc_flt_erase = {CRB_FAULT_KINDS_W{1'b0}};
    frc_flt_cause = frc_flt_span ? frc_cfg_alt_span_q[SPAN_FREEZE_LSB+:CRB_FREEZE_W] : {CRB_FREEZE_W{1'b0}};
    for (kind = 0; kind < CRB_FAULT_KINDS_W; kind = kind + 1) begin
      frc_flt_erase[kind] = frc_flt_active[kind] & frc_cfg_mask_q[kind*MASK_STRIDE+CRB_FLT_MASK_ERASE];
      if (frc_flt_active[kind]) begin
        frc_flt_cause = frc_flt_cause | frc_cfg_mask_q[kind*MASK_STRIDE+:CRB_FREEZE_W];
      end
    end
  end

  wire frc_flt_any = (|frc_flt_active) | frc_flt_span;

  assign frc_beat_fault = (|frc_flt_erase) | frc_flt_span;

  // ERASURE BEHIND A DECLARATION
  // The beat at the front-end output in the clock of a declaration is the
  // first one the fault flags. The main detector also erases the beats of
  // the sector ahead of it, so the pulse is delayed by the equalizer latency
  // to reach the detector input with that beat.
  reg frc_lol_prev_q;  // tr_lol in the clock before
  reg [CRB_EQ_LATENCY-1:0] frc_lol_line;

  wire frc_lol_erase_en = frc_cfg_mask_q[CRB_FAULT_LOL*MASK_STRIDE+CRB_FLT_MASK_ERASE];
  wire frc_lol_declare = tr_lol & ~frc_lol_prev_q & frc_lol_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_lol_prev_q <= 1'b0;
      frc_lol_line   <= {CRB_EQ_LATENCY{1'b0}};
    end else begin
      frc_lol_prev_q <= tr_lol;
      frc_lol_line   <= {frc_lol_line[CRB_EQ_LATENCY-2:0], frc_lol_declare & frc_lol_erase_en};
    end
  end

  assign frc_lol_erase = frc_lol_line[CRB_EQ_LATENCY-1];

  // HOLDOFF
  // Masks gathered since the last beat with no fault stay frozen until the
  // holdoff has run out on fault-free beats.
  reg [CRB_FREEZE_W-1:0] frc_hold_mask_q;
  reg [CRB_FLT_HOLDOFF_W-1:0] frc_hold_left_q;

  wire [CRB_FREEZE_W-1:0] frc_hold_mask_base = frc_flt_sos ? {CRB_FREEZE_W{1'b0}} : frc_hold_mask_q;
  wire [CRB_FLT_HOLDOFF_W-1:0] frc_hold_left_base = frc_flt_sos ? {CRB_FLT_HOLDOFF_W{1'b0}} : frc_hold_left_q;
  wire frc_hold_on = frc_hold_left_base != {CRB_FLT_HOLDOFF_W{1'b0}};
  wire [CRB_FREEZE_W-1:0] frc_beat_freeze = frc_flt_any ? (frc_hold_mask_base | frc_flt_cause) :
      frc_hold_on ? frc_hold_mask_base : {CRB_FREEZE_W{1'b0}};
  wire [CRB_FLT_HOLDOFF_W-1:0] frc_hold_left = frc_flt_any ? frc_cfg_holdoff_q :
      frc_hold_on ? frc_hold_left_base - HOLD_ONE : {CRB_FLT_HOLDOFF_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_hold_mask_q <= {CRB_FREEZE_W{1'b0}};
      frc_hold_left_q <= {CRB_FLT_HOLDOFF_W{1'b0}};
    end else if (frc_flt_valid) begin
      frc_hold_mask_q <= frc_beat_freeze;
      frc_hold_left_q <= frc_hold_left;
    end
  end

  // TIMING FREEZE FOR THE FREQUENCY ESTIMATE
  // The timing freeze that the detectors of this sector cause on their own,
  // with the same holdoff, as if no recorded span were applied, because they
  // judge the replayed codes again. A span beat whose envelope is already
  // low stays frozen too, because the dropout fault is raised only after
  // its run of low beats and the recorded span starts at the first of them.
  reg frc_own_hold_q;
  reg [CRB_FLT_HOLDOFF_W-1:0] frc_own_left_q;
  reg frc_own_cause;

  always @(*) begin
    frc_own_cause = 1'b0;
    for (kind = 0; kind < CRB_FAULT_KINDS_W; kind = kind + 1) begin
      frc_own_cause = frc_own_cause |
          (frc_flt_active[kind] & frc_cfg_mask_q[kind*MASK_STRIDE+CRB_FREEZE_TIMING]);
    end
  end

  wire frc_own_any = |frc_flt_active;
  wire frc_own_hold_base = ~frc_flt_sos & frc_own_hold_q;
  wire [CRB_FLT_HOLDOFF_W-1:0] frc_own_left_base = frc_flt_sos ? {CRB_FLT_HOLDOFF_W{1'b0}} : frc_own_left_q;
  wire frc_own_hold_on = frc_own_left_base != {CRB_FLT_HOLDOFF_W{1'b0}};
  wire frc_own_beat = frc_own_any ? (frc_own_hold_base | frc_own_cause) :
      (frc_own_hold_on & frc_own_hold_base);
  wire [CRB_FLT_HOLDOFF_W-1:0] frc_own_left = frc_own_any ? frc_cfg_holdoff_q :
      frc_own_hold_on ? frc_own_left_base - HOLD_ONE : {CRB_FLT_HOLDOFF_W{1'b0}};
  wire frc_own_span_low = frc_flt_span & frc_cfg_alt_span_q[SPAN_FREEZE_LSB+CRB_FREEZE_TIMING] & frc_drop_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_own_hold_q <= 1'b0;
      frc_own_left_q <= {CRB_FLT_HOLDOFF_W{1'b0}};
      frc_estimate_freeze <= 1'b0;
    end else begin
      if (frc_flt_valid) begin
        frc_own_hold_q <= frc_own_beat;
        frc_own_left_q <= frc_own_left;
      end
      frc_estimate_freeze <= frc_flt_valid & (frc_own_beat | frc_own_span_low);
    end
  end

  // LOOP CONTROLS
  // The freeze belongs to the beat that left the front end in the clock
  // before, and each loop delays it to the stage where it takes that beat's
  // error. The asperity mode acts at the front end and drops when the next
  // sector enters it.
  wire frc_ta_comp = frc_flt_replay ? frc_cfg_alt_ta_comp_q : frc_cfg_ta_comp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_freeze <= {CRB_FREEZE_W{1'b0}};
    end else begin
      frc_freeze <= frc_flt_valid ? frc_beat_freeze : {CRB_FREEZE_W{1'b0}};
    end
  end

  // The asperity flag of the beat goes to the lock detector with its freeze.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_ta_beat <= 1'b0;
    end else begin
      frc_ta_beat <= frc_flt_valid & frc_ta_active;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_ta_mode <= 1'b0;
    end else if (frc_flt_entry_sos) begin
      frc_ta_mode <= 1'b0;
    end else if (frc_flt_valid) begin
      frc_ta_mode <= frc_ta_active & frc_ta_comp;
    end
  end

  // SECTOR FAULT KINDS
  reg [CRB_SPAN_KINDS_W-1:0] frc_kinds_q;

  wire [CRB_SPAN_KINDS_W-1:0] frc_kinds = (frc_flt_sos ? {CRB_SPAN_KINDS_W{1'b0}} : frc_kinds_q) |
      frc_flt_active[CRB_SPAN_KINDS_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_kinds_q <= {CRB_SPAN_KINDS_W{1'b0}};
    end else if (frc_flt_valid) begin
      frc_kinds_q <= frc_kinds;
    end
  end

  // DEFECT SPANS
  wire [CRB_BEAT_IDX_W-1:0] frc_span_back_drop = {
    {(CRB_BEAT_IDX_W - DROP_TIME_W) {1'b0}}, frc_drop_need - RUN_ONE
  };
  wire frc_span_overflow_now;

  crb_frc_fault_span u_span (
      .clk(clk),
      .rst_n(rst_n),
      .frc_flt_valid(frc_flt_valid),
      .frc_flt_sos(frc_flt_sos),
      .frc_flt_eos(frc_flt_eos),
      .frc_flt_replay(frc_flt_replay),
      .frc_flt_tag(frc_flt_sb_s2[CRB_SB_TAG_LSB+:CRB_TAG_W]),
      .frc_span_distance(frc_cfg_merge_q),
      .frc_span_kinds(frc_flt_active[CRB_SPAN_KINDS_W-1:0]),
      .frc_span_ta_raise(frc_ta_raise),
      .frc_span_drop_raise(frc_drop_raise),
      .frc_span_back_drop(frc_span_back_drop),
      .frc_span_overflow_now(frc_span_overflow_now),
      .frc_rec_done(frc_rec_done),
      .frc_rec_tag(frc_rec_tag),
      .frc_rec_first(frc_rec_first),
      .frc_rec_last(frc_rec_last),
      .frc_rec_valid(frc_rec_valid),
      .frc_rec_kinds(frc_rec_kinds),
      .frc_rec_count(frc_rec_count),
      .frc_rec_overflow(frc_rec_overflow)
  );

  // SECTOR STATUS QUEUE
  // An entry is written when a sector's last beat leaves the front end, its
  // loss-of-lock bits when its lock record closes, and it is read in the
  // clock sync_done posts that sector.
  reg [QUEUE_DEPTH*ENTRY_W-1:0] frc_queue;
  reg [QUEUE_W-1:0] frc_queue_wr_q;
  reg [QUEUE_W-1:0] frc_queue_lol_q;
  reg [QUEUE_W-1:0] frc_queue_rd_q;
  genvar slot;

  generate
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_queue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          frc_queue[slot*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
        end else begin
          if (frc_flt_eos && (frc_queue_wr_q == slot)) begin
            frc_queue[slot*ENTRY_W+:CRB_SPAN_KINDS_W] <= frc_kinds;
            frc_queue[slot*ENTRY_W+ENTRY_OVERFLOW] <= frc_span_overflow_now;
          end
          if (frc_lol_close && (frc_queue_lol_q == slot)) begin
            frc_queue[slot*ENTRY_W+ENTRY_LOL] <= frc_lol_seen;
            frc_queue[slot*ENTRY_W+ENTRY_LOCK_LOST] <= frc_lol_seen | ~tr_lock;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frc_queue_wr_q  <= {QUEUE_W{1'b0}};
      frc_queue_lol_q <= {QUEUE_W{1'b0}};
      frc_queue_rd_q  <= {QUEUE_W{1'b0}};
    end else begin
      if (frc_flt_eos) begin
        frc_queue_wr_q <= frc_queue_wr_q + QUEUE_ONE;
      end
      if (frc_lol_close) begin
        frc_queue_lol_q <= frc_queue_lol_q + QUEUE_ONE;
      end
      if (sync_done) begin
        frc_queue_rd_q <= frc_queue_rd_q + QUEUE_ONE;
      end
    end
  end

  wire [ENTRY_W-1:0] frc_queue_head = frc_queue[frc_queue_rd_q*ENTRY_W+:ENTRY_W];

  assign frc_fault_kinds = {frc_queue_head[ENTRY_LOL], frc_queue_head[CRB_SPAN_KINDS_W-1:0]};
  assign frc_span_overflow = frc_queue_head[ENTRY_OVERFLOW];
  assign frc_sect_lock_lost = frc_queue_head[ENTRY_LOCK_LOST];

endmodule
