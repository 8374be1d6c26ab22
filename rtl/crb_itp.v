// Replay interpolator: elastic read of the raw codes and an eight-lane polyphase FIR.
module crb_itp (
    clk,
    rst_n,
    frc_raw_valid,
    frc_raw_data,
    frc_raw_beat,
    frc_raw_last,
    frc_raw_live,
    frc_sect_beats,
    frc_pass_start,
    frc_pass_retimed,
    frc_pass_abort,
    frc_span_first,
    frc_span_last,
    frc_span_valid,
    regs_alt_span,
    frc_slew_beat,
    frc_slew_live,
    tr_itp_phase,
    itp_raw_ready,
    itp_valid,
    itp_sos,
    itp_eos,
    itp_data,
    itp_fullscale,
    itp_span
);

  `include "crb_defs.vh"
  `include "crb_itp_coef.vh"

  localparam DEPTH = 16;  // raw beats held ahead of the window
  localparam PTR_W = 4;
  localparam LEVEL_W = PTR_W + 1;
  localparam FILL_HELD = 2;
  localparam FILL_RETIMED = DEPTH;
  localparam WIN_BEATS = 3;
  localparam WIN_W = WIN_BEATS * CRB_ADC_BUS_W;
  localparam OFFSET_W = 3;
  localparam TAP_SAMPLES = CRB_LANES + CRB_ITP_TAPS - 1;
  localparam TAP_BUS_W = TAP_SAMPLES * CRB_ADC_W;
  localparam ROW_W = CRB_ITP_TAPS * CRB_ITP_COEF_W;
  localparam PROD_W = CRB_ADC_W + CRB_ITP_COEF_W;
  localparam SUM_W = PROD_W + 3;
  localparam ROUND_SHIFT = CRB_ITP_COEF_FRAC - CRB_RPL_FRAC;
  localparam POS_W = CRB_BEAT_IDX_W + 1;
  localparam [LEVEL_W-1:0] LEVEL_ONE = 1;
  localparam [LEVEL_W-1:0] LEVEL_TWO = 2;
  localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH;
  localparam [LEVEL_W-1:0] LEVEL_HELD = FILL_HELD;
  localparam [LEVEL_W-1:0] LEVEL_RETIMED = FILL_RETIMED;
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [OFFSET_W-1:0] OFFSET_START = 5;  // lane 0 of beat 0 sits on tap 3
  localparam [POS_W-1:0] POS_ONE = 1;
  localparam [POS_W-1:0] POS_TWO = 2;
  localparam [POS_W-1:0] POS_THREE = 3;
  localparam [CRB_ITP_PHASE_W-1:0] ROW_HALF = 5'd16;  // nearest code is n + 1 from here
  localparam [OFFSET_W-1:0] OFFSET_FIRST_NEXT = 5;  // lane 0 base in the next raw beat
  localparam [OFFSET_W-1:0] OFFSET_LAST_NEXT = 6;  // lane 7 base in the next raw beat
  localparam [CRB_ADC_W-1:0] CODE_MIN = 6'b100000;  // -32
  localparam [CRB_ADC_W-1:0] CODE_MAX = 6'b011111;  // +31
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam signed [SUM_W-1:0] SAMPLE_MAX = 127;
  localparam signed [SUM_W-1:0] SAMPLE_MIN = -128;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_FILL = 2'd1;
  localparam [STATE_W-1:0] STATE_RUN = 2'd2;
  localparam TARGET_WIN_W = WIN_BEATS * CRB_LIVE_PHASE_W;
  localparam [OFFSET_W-1:0] OFFSET_NEXT_BEAT = 5;  // sample b + 8 is in the newest window beat from here
  localparam signed [CRB_LIVE_PHASE_W-1:0] SLEW_UP = CRB_DEROT_SLEW;
  localparam signed [CRB_LIVE_PHASE_W-1:0] SLEW_DOWN = -CRB_DEROT_SLEW;
  localparam ADVANCE_W = 2;  // raw beats moved into the window per output beat
  localparam [ADVANCE_W-1:0] ADVANCE_HOLD = 2'd0;
  localparam [ADVANCE_W-1:0] ADVANCE_ONE = 2'd1;
  localparam [ADVANCE_W-1:0] ADVANCE_TWO = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire frc_raw_valid;
  input wire [CRB_ADC_BUS_W-1:0] frc_raw_data;
  input wire [CRB_BEAT_IDX_W-1:0] frc_raw_beat;
  input wire frc_raw_last;
  input wire [CRB_LIVE_PHASE_W-1:0] frc_raw_live;
  input wire [CRB_BEAT_IDX_W-1:0] frc_sect_beats;  // captured beats of the sector, without the tail
  input wire frc_pass_start;
  input wire frc_pass_retimed;
  input wire frc_pass_abort;
  input wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_first;
  input wire [CRB_SPANS*CRB_BEAT_IDX_W-1:0] frc_span_last;
  input wire [CRB_SPANS-1:0] frc_span_valid;
  input wire [CRB_ALT_SPAN_W-1:0] regs_alt_span;
  input wire [CRB_BEAT_IDX_W-1:0] frc_slew_beat;
  input wire [CRB_LIVE_PHASE_W-1:0] frc_slew_live;
  input wire [CRB_PHASE_W-1:0] tr_itp_phase;
  output reg itp_raw_ready;
  output reg itp_valid;
  output reg itp_sos;
  output reg itp_eos;
  output reg [CRB_RPL_BUS_W-1:0] itp_data;
  output reg [CRB_LANES-1:0] itp_fullscale;
  output reg itp_span;

  // PASS STATE
  reg [STATE_W-1:0] itp_state;
  reg itp_retimed;
  reg itp_last_seen;  // the raw beat with frc_raw_last was taken
  reg [CRB_BEAT_IDX_W-1:0] itp_last_beat;
  wire itp_clear = frc_pass_start || frc_pass_abort;

  // RAW BUFFER
  reg [CRB_ADC_BUS_W-1:0] itp_buf[0:DEPTH-1];
  reg [PTR_W-1:0] itp_wr_ptr;
  reg [PTR_W-1:0] itp_rd_ptr;
  reg [LEVEL_W-1:0] itp_level;
  wire itp_push = frc_raw_valid && itp_raw_ready && !itp_clear;

  // De-rotation target of each raw beat, relative to the slew beat
  reg [CRB_LIVE_PHASE_W-1:0] itp_target_buf[0:DEPTH-1];
  wire itp_after_slew = frc_raw_beat >= frc_slew_beat;
  wire [CRB_LIVE_PHASE_W-1:0] itp_target_in = itp_after_slew ? frc_raw_live - frc_slew_live : {CRB_LIVE_PHASE_W{1'b0}};

  always @(posedge clk) begin
    if (itp_push) begin
      itp_buf[itp_wr_ptr] <= frc_raw_data;
      itp_target_buf[itp_wr_ptr] <= itp_target_in;
    end
  end

  // Beats not yet taken read as zeros, which covers the end of the capture.
  wire itp_have0 = itp_level >= LEVEL_ONE;
  wire itp_have1 = itp_level >= LEVEL_TWO;
  wire [CRB_ADC_BUS_W-1:0] itp_head0 = itp_have0 ? itp_buf[itp_rd_ptr] : {CRB_ADC_BUS_W{1'b0}};
  wire [CRB_ADC_BUS_W-1:0] itp_head1 = itp_have1 ? itp_buf[itp_rd_ptr+PTR_ONE] : {CRB_ADC_BUS_W{1'b0}};
  wire [CRB_LIVE_PHASE_W-1:0] itp_head0_target = itp_have0 ? itp_target_buf[itp_rd_ptr] : {CRB_LIVE_PHASE_W{1'b0}};
  wire [CRB_LIVE_PHASE_W-1:0] itp_head1_target = itp_have1 ? itp_target_buf[itp_rd_ptr+PTR_ONE] : {CRB_LIVE_PHASE_W{1'b0}};

  // WINDOW STATE
  reg [WIN_W-1:0] itp_win;  // three raw beats, oldest in the low bits
  reg [OFFSET_W-1:0] itp_offset;  // first tap sample of lane 0 in the window
  reg [POS_W-1:0] itp_popped;  // raw beats moved into the window
  reg [CRB_BEAT_IDX_W-1:0] itp_count;  // output beats formed
  reg [CRB_PHASE_W-1:0] itp_phase_prev;
  reg [TARGET_WIN_W-1:0] itp_win_target;  // de-rotation targets of the window beats
  reg [CRB_LIVE_PHASE_W-1:0] itp_derot;  // a[m] of the beat formed in this clock

  // BEAT START
  wire itp_filled = itp_last_seen || (itp_level >= (itp_retimed ? LEVEL_RETIMED : LEVEL_HELD));
  wire itp_first = (itp_state == STATE_FILL) && itp_filled;
  wire itp_stop;
  wire itp_go = (itp_first || (itp_state == STATE_RUN)) && !itp_stop && !itp_clear;

  // DE-ROTATION
  // a[m + 1] is taken from the window of beat m - 1 (sample b[m - 1] + 8), so
  // the clamp stays off the phase path and only a 7-bit subtract is added.
  wire itp_target_late = itp_offset >= OFFSET_NEXT_BEAT;
  wire [CRB_LIVE_PHASE_W-1:0] itp_target = itp_target_late ? itp_win_target[2*CRB_LIVE_PHASE_W+:CRB_LIVE_PHASE_W] :
      itp_win_target[CRB_LIVE_PHASE_W+:CRB_LIVE_PHASE_W];
  wire signed [CRB_LIVE_PHASE_W-1:0] itp_derot_error = itp_target - itp_derot;
  reg signed [CRB_LIVE_PHASE_W-1:0] itp_derot_step;

  always @(*) begin
    if (itp_derot_error > SLEW_UP) begin
      itp_derot_step = SLEW_UP;
    end else if (itp_derot_error < SLEW_DOWN) begin
      itp_derot_step = SLEW_DOWN;
    end else begin
      itp_derot_step = itp_derot_error;
    end
  end
  wire [CRB_LIVE_PHASE_W-1:0] itp_derot_next = itp_derot + itp_derot_step;

  // SLIP
  wire [CRB_PHASE_W-1:0] itp_phase = itp_retimed ? tr_itp_phase - itp_derot[CRB_PHASE_W-1:0] : {CRB_PHASE_W{1'b0}};
  wire [CRB_PHASE_W-1:0] itp_delta = itp_phase - itp_phase_prev;
  wire itp_wrap_up = !itp_delta[CRB_PHASE_W-1] && (itp_phase < itp_phase_prev);
  wire itp_wrap_down = itp_delta[CRB_PHASE_W-1] && (itp_phase > itp_phase_prev);
  wire itp_slip_up = itp_wrap_up && !itp_first;
  wire itp_slip_down = itp_wrap_down && !itp_first;

  // WINDOW ADVANCE
  reg [ADVANCE_W-1:0] itp_advance;
  reg [OFFSET_W-1:0] itp_offset_next;
  reg [WIN_W-1:0] itp_win_next;
  reg [TARGET_WIN_W-1:0] itp_win_target_next;

  always @(*) begin
    itp_advance = ADVANCE_ONE;
    itp_offset_next = itp_offset;
    if (itp_first) begin
      itp_advance = ADVANCE_TWO;
    end else if (itp_slip_down && (itp_offset == {OFFSET_W{1'b0}})) begin
      itp_advance = ADVANCE_HOLD;
      itp_offset_next = {OFFSET_W{1'b1}};
    end else if (itp_slip_down) begin
      itp_offset_next = itp_offset - 1'b1;
    end else if (itp_slip_up && (itp_offset == {OFFSET_W{1'b1}})) begin
      itp_advance = ADVANCE_TWO;
      itp_offset_next = {OFFSET_W{1'b0}};
    end else if (itp_slip_up) begin
      itp_offset_next = itp_offset + 1'b1;
    end

    case (itp_advance)
      ADVANCE_HOLD: begin
        itp_win_next = itp_win;
        itp_win_target_next = itp_win_target;
      end
      ADVANCE_ONE: begin
        itp_win_next = {itp_head0, itp_win[WIN_W-1:CRB_ADC_BUS_W]};
        itp_win_target_next = {itp_head0_target, itp_win_target[TARGET_WIN_W-1:CRB_LIVE_PHASE_W]};
      end
      default: begin
        itp_win_next = {itp_head1, itp_head0, itp_win[WIN_W-1:2*CRB_ADC_BUS_W]};
        itp_win_target_next = {
          itp_head1_target, itp_head0_target, itp_win_target[TARGET_WIN_W-1:2*CRB_LIVE_PHASE_W]
        };
      end
    endcase
  end

  // Real beats leave the buffer, zero beats past its level do not.
  wire [LEVEL_W-1:0] itp_advance_level = {{(LEVEL_W - ADVANCE_W) {1'b0}}, itp_advance};
  wire [LEVEL_W-1:0] itp_pop = !itp_go ? {LEVEL_W{1'b0}} : (itp_advance_level > itp_level) ? itp_level : itp_advance_level;
  wire [LEVEL_W-1:0] itp_level_next = itp_level - itp_pop + {{(LEVEL_W - 1) {1'b0}}, itp_push};

  // TAP SELECTION
  reg [TAP_BUS_W-1:0] itp_taps;
  wire [31:0] itp_offset_index = {{(32 - OFFSET_W) {1'b0}}, itp_offset_next};
  integer position;

  always @(*) begin
    itp_taps = {TAP_BUS_W{1'b0}};
    for (position = 0; position < TAP_SAMPLES; position = position + 1) begin
      itp_taps[position*CRB_ADC_W+:CRB_ADC_W] = itp_win_next[(position+itp_offset_index)*CRB_ADC_W+:CRB_ADC_W];
    end
  end
  wire [CRB_ITP_PHASE_W-1:0] itp_row = itp_phase[CRB_PHASE_W-1-:CRB_ITP_PHASE_W];
  wire itp_near_next = itp_row >= ROW_HALF;

  reg [CRB_LANES-1:0] itp_full_now;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < CRB_LANES; lane = lane + 1) begin
      itp_full_now[lane] = 1'b0;
      if (itp_near_next) begin
        itp_full_now[lane] = (itp_taps[(CRB_ITP_CENTER+lane+1)*CRB_ADC_W+:CRB_ADC_W] == CODE_MIN) ||
            (itp_taps[(CRB_ITP_CENTER+lane+1)*CRB_ADC_W+:CRB_ADC_W] == CODE_MAX);
      end else begin
        itp_full_now[lane] = (itp_taps[(CRB_ITP_CENTER+lane)*CRB_ADC_W+:CRB_ADC_W] == CODE_MIN) ||
            (itp_taps[(CRB_ITP_CENTER+lane)*CRB_ADC_W+:CRB_ADC_W] == CODE_MAX);
      end
    end
  end

  // PASS CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_state <= STATE_IDLE;
      itp_retimed <= 1'b0;
      itp_last_seen <= 1'b0;
      itp_last_beat <= {CRB_BEAT_IDX_W{1'b0}};
      itp_wr_ptr <= {PTR_W{1'b0}};
      itp_rd_ptr <= {PTR_W{1'b0}};
      itp_level <= {LEVEL_W{1'b0}};
      itp_raw_ready <= 1'b0;
      itp_offset <= OFFSET_START;
      itp_popped <= {POS_W{1'b0}};
      itp_count <= {CRB_BEAT_IDX_W{1'b0}};
      itp_phase_prev <= {CRB_PHASE_W{1'b0}};
      itp_derot <= {CRB_LIVE_PHASE_W{1'b0}};
    end else if (itp_clear) begin
      itp_state <= frc_pass_start ? STATE_FILL : STATE_IDLE;
      itp_retimed <= frc_pass_start && frc_pass_retimed;
      itp_last_seen <= 1'b0;
      itp_wr_ptr <= {PTR_W{1'b0}};
      itp_rd_ptr <= {PTR_W{1'b0}};
      itp_level <= {LEVEL_W{1'b0}};
      itp_raw_ready <= frc_pass_start;
      itp_offset <= OFFSET_START;
      itp_popped <= {POS_W{1'b0}};
      itp_count <= {CRB_BEAT_IDX_W{1'b0}};
      itp_derot <= {CRB_LIVE_PHASE_W{1'b0}};
    end else begin
      if (itp_push) begin
        itp_wr_ptr <= itp_wr_ptr + PTR_ONE;
      end
      if (itp_push && frc_raw_last) begin
        itp_last_seen <= 1'b1;
        itp_last_beat <= frc_raw_beat;
      end
      itp_rd_ptr <= itp_rd_ptr + itp_pop[PTR_W-1:0];
      itp_level <= itp_level_next;
      itp_raw_ready <= (itp_state != STATE_IDLE) && !itp_stop && !(itp_push && frc_raw_last) &&
          !itp_last_seen && (itp_level_next < LEVEL_FULL);

      if (itp_stop) begin
        itp_state <= STATE_IDLE;
      end else if (itp_first) begin
        itp_state <= STATE_RUN;
      end

      if (itp_go) begin
        itp_offset <= itp_offset_next;
        itp_popped <= itp_popped + {{(POS_W - ADVANCE_W) {1'b0}}, itp_advance};
        itp_count <= itp_count + {{(CRB_BEAT_IDX_W - 1) {1'b0}}, 1'b1};
        itp_phase_prev <= itp_phase;
        if (itp_retimed) begin
          itp_derot <= itp_derot_next;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (frc_pass_start) begin
      itp_win <= {WIN_W{1'b0}};
      itp_win_target <= {TARGET_WIN_W{1'b0}};
    end else if (itp_go) begin
      itp_win <= itp_win_next;
      itp_win_target <= itp_win_target_next;
    end
  end

  // STAGE 1: TAPS AND COEFFICIENT ROW
  reg itp_valid_s1;
  reg itp_sos_s1;
  reg [OFFSET_W-1:0] itp_offset_s1;
  reg [POS_W-1:0] itp_popped_s1;
  reg itp_sect_last_s1;  // the beat is the sector's last
  reg [TAP_BUS_W-1:0] itp_taps_s1;
  reg [ROW_W-1:0] itp_coef_s1;
  reg [CRB_LANES-1:0] itp_full_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_valid_s1 <= 1'b0;
      itp_sos_s1 <= 1'b0;
      itp_offset_s1 <= {OFFSET_W{1'b0}};
      itp_popped_s1 <= {POS_W{1'b0}};
      itp_sect_last_s1 <= 1'b0;
    end else begin
      itp_valid_s1 <= itp_go;
      itp_sect_last_s1 <= itp_go && (itp_count == frc_sect_beats - {{(CRB_BEAT_IDX_W - 1) {1'b0}}, 1'b1});
      itp_sos_s1   <= itp_go && itp_first;
      if (itp_go) begin
        itp_offset_s1 <= itp_offset_next;
        itp_popped_s1 <= itp_popped + {{(POS_W - ADVANCE_W) {1'b0}}, itp_advance};
      end
    end
  end

  always @(posedge clk) begin
    itp_taps_s1 <= itp_taps;
    itp_coef_s1 <= CRB_ITP_COEF[itp_row*ROW_W+:ROW_W];
    itp_full_s1 <= itp_full_now;
  end

  // END OF PASS
  // The beat in stage 1 is the last when the next one would reach past the
  // raw beats read, or in a retimed pass when it is the sector's last beat.
  // Stage 1 is refilled in the same clock, so the stop squashes it.
  wire [POS_W-1:0] itp_last_pos = {1'b0, itp_last_beat};
  wire itp_offset_zero = itp_offset_s1 == {OFFSET_W{1'b0}};
  wire [POS_W-1:0] itp_end_pos = itp_retimed ? (itp_popped_s1 - POS_ONE - {{(POS_W - 1) {1'b0}}, itp_offset_zero}) :
      (itp_popped_s1 - POS_TWO);
  assign itp_stop = itp_valid_s1 && ((itp_last_seen && (itp_end_pos >= itp_last_pos)) || (itp_retimed && itp_sect_last_s1));

  // SPANS
  // Captured beats covered by the beat in stage 1: q0 from its lane 0 and q1
  // from its lane 7, the window holding beats popped - 3 to popped - 1.
  wire [POS_W-1:0] itp_cover_first = itp_popped_s1 - POS_THREE + {{(POS_W - 1) {1'b0}}, (itp_offset_s1 >= OFFSET_FIRST_NEXT)};
  wire [POS_W-1:0] itp_cover_last = itp_popped_s1 - POS_TWO + {{(POS_W - 1) {1'b0}}, (itp_offset_s1 >= OFFSET_LAST_NEXT)};
  wire [CRB_SPAN_LEAD_W-1:0] itp_lead = regs_alt_span[CRB_ALT_SPAN_LEAD_LSB+:CRB_SPAN_LEAD_W];
  wire [POS_W-1:0] itp_cover_lead = itp_cover_last + {{(POS_W - CRB_SPAN_LEAD_W) {1'b0}}, itp_lead};

  reg itp_span_now;
  integer span;

  always @(*) begin
    itp_span_now = 1'b0;
    for (span = 0; span < CRB_SPANS; span = span + 1) begin
      if (frc_span_valid[span] && (itp_cover_first <= {1'b0, frc_span_last[span*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W]}) &&
          (itp_cover_lead >= {1'b0, frc_span_first[span*CRB_BEAT_IDX_W+:CRB_BEAT_IDX_W]})) begin
        itp_span_now = 1'b1;
      end
    end
    itp_span_now = itp_span_now && regs_alt_span[CRB_ALT_SPAN_EN];
  end

  // STAGE 2: PRODUCTS
  reg itp_valid_s2;
  reg itp_sos_s2;
  reg itp_eos_s2;
  reg itp_span_s2;
  reg [CRB_LANES-1:0] itp_full_s2;
  reg [CRB_LANES*CRB_ITP_TAPS*PROD_W-1:0] itp_prod_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_valid_s2 <= 1'b0;
      itp_sos_s2   <= 1'b0;
      itp_eos_s2   <= 1'b0;
      itp_span_s2  <= 1'b0;
      itp_full_s2  <= {CRB_LANES{1'b0}};
    end else begin
      itp_valid_s2 <= itp_valid_s1 && !itp_clear;
      itp_sos_s2   <= itp_sos_s1;
      itp_eos_s2   <= itp_stop;
      itp_span_s2  <= itp_span_now;
      itp_full_s2  <= itp_full_s1;
    end
  end

  genvar lane_index;
  genvar tap_index;
  generate
    for (lane_index = 0; lane_index < CRB_LANES; lane_index = lane_index + 1) begin : g_lane
      for (tap_index = 0; tap_index < CRB_ITP_TAPS; tap_index = tap_index + 1) begin : g_tap
        wire signed [CRB_ADC_W-1:0] sample = itp_taps_s1[(lane_index+tap_index)*CRB_ADC_W+:CRB_ADC_W];
        wire signed [CRB_ITP_COEF_W-1:0] coef = itp_coef_s1[tap_index*CRB_ITP_COEF_W+:CRB_ITP_COEF_W];
        wire signed [PROD_W-1:0] product = sample * coef;

        always @(posedge clk) begin
          itp_prod_s2[(lane_index*CRB_ITP_TAPS+tap_index)*PROD_W+:PROD_W] <= product;
        end
      end
    end
  endgenerate

  // STAGE 3: SUM, ROUND AND SATURATE
  reg signed [SUM_W-1:0] itp_sum;
  reg signed [SUM_W-1:0] itp_rounded;
  reg [CRB_RPL_BUS_W-1:0] itp_data_next;
  integer out_lane;
  integer tap;

  always @(*) begin
    for (out_lane = 0; out_lane < CRB_LANES; out_lane = out_lane + 1) begin
      itp_sum = {SUM_W{1'b0}};
      for (tap = 0; tap < CRB_ITP_TAPS; tap = tap + 1) begin
        itp_sum = itp_sum + {{(SUM_W - PROD_W) {itp_prod_s2[(out_lane*CRB_ITP_TAPS+tap+1)*PROD_W-1]}},
                             itp_prod_s2[(out_lane*CRB_ITP_TAPS+tap)*PROD_W+:PROD_W]};
      end
      itp_rounded = (itp_sum + ROUND_HALF) >>> ROUND_SHIFT;
      if (itp_rounded > SAMPLE_MAX) begin
        itp_data_next[out_lane*CRB_RPL_W+:CRB_RPL_W] = SAMPLE_MAX[CRB_RPL_W-1:0];
      end else if (itp_rounded < SAMPLE_MIN) begin
        itp_data_next[out_lane*CRB_RPL_W+:CRB_RPL_W] = SAMPLE_MIN[CRB_RPL_W-1:0];
      end else begin
        itp_data_next[out_lane*CRB_RPL_W+:CRB_RPL_W] = itp_rounded[CRB_RPL_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      itp_valid <= 1'b0;
      itp_sos <= 1'b0;
      itp_eos <= 1'b0;
      itp_span <= 1'b0;
      itp_fullscale <= {CRB_LANES{1'b0}};
    end else begin
      itp_valid <= itp_valid_s2 && !itp_clear;
      itp_sos <= itp_valid_s2 && itp_sos_s2 && !itp_clear;
      itp_eos <= itp_valid_s2 && itp_eos_s2 && !itp_clear;
      itp_span <= itp_valid_s2 && itp_span_s2 && !itp_clear;
      itp_fullscale <= (itp_valid_s2 && !itp_clear) ? itp_full_s2 : {CRB_LANES{1'b0}};
    end
  end

  always @(posedge clk) begin
    itp_data <= itp_data_next;
  end

endmodule
