// One radix-4 Viterbi engine with its window sample buffer.
module crb_vit_engine (
    clk,
    rst_n,
    vit_start,
    vit_window0,
    vit_beat,
    vit_beat_eos,
    vit_ideal,
    vit_path_ok,
    vit_bm_shift,
    vit_dec
);

  `include "crb_defs.vh"

  localparam STATES = CRB_VIT_STATES;
  localparam STATE_W = $clog2(STATES);
  localparam PREDS = 4;
  localparam PRED_W = $clog2(PREDS);
  localparam PATHS = STATES * PREDS;
  localparam BRANCHES = 2 * STATES;
  localparam IDEAL_W = CRB_TARGET_W + $clog2(CRB_TARGET_TAPS);  // sum of the taps
  localparam PAIR_W = CRB_VIT_BM_W + 1;
  localparam SYMBOL_PAIR_W = 2 * CRB_EQ_W;
  localparam WIN_SYMBOLS = CRB_VIT_WIN_WARM + CRB_VIT_WIN_DECIDE + CRB_VIT_WIN_TAIL;
  localparam SLOTS = WIN_SYMBOLS / CRB_LANES;  // beats held per window
  localparam SLOT_W = $clog2(SLOTS);
  localparam SLOT_PAIR_W = $clog2(CRB_LANES / 2);  // symbol pair within a beat
  localparam PAIR_IDX_W = SLOT_W + SLOT_PAIR_W;
  localparam POS_W = $clog2(CRB_VIT_WIN_DECIDE / 2);
  localparam integer WARM_SLOTS_I = CRB_VIT_WIN_WARM / CRB_LANES;
  localparam integer LAST_SLOT_I = SLOTS - 1;
  localparam integer LAST_SLOT_W0_I = SLOTS - 1 - WARM_SLOTS_I;  // window 0 has no warm-up
  localparam integer WARM_PAIRS_I = CRB_VIT_WIN_WARM / 2;
  localparam integer DECIDE_PAIRS_I = CRB_VIT_WIN_DECIDE / 2;
  localparam [SLOT_W-1:0] WARM_SLOTS = WARM_SLOTS_I[SLOT_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT = LAST_SLOT_I[SLOT_W-1:0];
  localparam [SLOT_W-1:0] LAST_SLOT_W0 = LAST_SLOT_W0_I[SLOT_W-1:0];
  localparam [PAIR_IDX_W-1:0] WARM_PAIRS = WARM_PAIRS_I[PAIR_IDX_W-1:0];
  localparam [PAIR_IDX_W-1:0] DECIDE_PAIRS = DECIDE_PAIRS_I[PAIR_IDX_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire vit_start;
  input wire vit_window0;
  input wire [CRB_EQ_BUS_W-1:0] vit_beat;
  input wire vit_beat_eos;
  input wire [BRANCHES*IDEAL_W-1:0] vit_ideal;
  input wire [PATHS-1:0] vit_path_ok;
  input wire [CRB_VIT_SHIFT_W-1:0] vit_bm_shift;
  output wire [CRB_VIT_WIN_DECIDE-1:0] vit_dec;

  genvar slot;
  genvar state;
  genvar pred;

  // SAMPLE BUFFER WRITE
  reg vit_wr_active;
  reg [SLOT_W-1:0] vit_wr_slot;
  reg vit_window0_q;
  reg vit_end_known;
  reg [SLOT_W-1:0] vit_end_slot;
  reg [SLOTS*CRB_EQ_BUS_W-1:0] vit_buffer;

  wire [SLOT_W-1:0] vit_slot = vit_start ? {SLOT_W{1'b0}} : vit_wr_slot;
  wire vit_window0_now = vit_start ? vit_window0 : vit_window0_q;
  wire vit_writing = vit_start | vit_wr_active;
  wire vit_slot_full = vit_slot == (vit_window0_now ? LAST_SLOT_W0 : LAST_SLOT);
  wire vit_closing = vit_writing & (vit_beat_eos | vit_slot_full);

  // A window other than 0 whose sector ends inside its warm-up decides
  // nothing, so it is dropped to free the engine for the next sector.
  wire vit_abort = vit_writing & vit_beat_eos & ~vit_window0_now & (vit_slot < WARM_SLOTS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_wr_active <= 1'b0;
      vit_wr_slot   <= {SLOT_W{1'b0}};
      vit_window0_q <= 1'b0;
      vit_end_known <= 1'b0;
      vit_end_slot  <= {SLOT_W{1'b0}};
    end else begin
      if (vit_start) begin
        vit_window0_q <= vit_window0;
      end

      if (vit_writing) begin
        vit_wr_active <= ~vit_closing;
        vit_wr_slot   <= vit_slot + 1'b1;
        vit_end_known <= vit_closing;
        vit_end_slot  <= vit_slot;
      end
    end
  end

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      always @(posedge clk) begin
        if (vit_writing && vit_slot == slot) begin
          vit_buffer[slot*CRB_EQ_BUS_W+:CRB_EQ_BUS_W] <= vit_beat;
        end
      end
    end
  endgenerate

  // SAMPLE BUFFER READ
  // Reading starts the clock after the first beat is written and runs at a
  // symbol pair per clock, four times the arrival rate, so a slot is always
  // written before it is read.
  reg vit_rd_active;
  reg [PAIR_IDX_W-1:0] vit_rd_pair;

  wire [SLOT_W-1:0] vit_rd_slot = vit_rd_pair[PAIR_IDX_W-1:SLOT_PAIR_W];
  wire vit_rd_last = vit_rd_active & vit_end_known & (vit_rd_slot == vit_end_slot) & (&vit_rd_pair[SLOT_PAIR_W-1:0]);
  wire [PAIR_IDX_W-1:0] vit_rd_pos = vit_window0_q ? vit_rd_pair : vit_rd_pair - WARM_PAIRS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_rd_active <= 1'b0;
      vit_rd_pair   <= {PAIR_IDX_W{1'b0}};
    end else if (vit_start & ~vit_abort) begin
      vit_rd_active <= 1'b1;
      vit_rd_pair   <= {PAIR_IDX_W{1'b0}};
    end else if (vit_abort | vit_rd_last) begin
      vit_rd_active <= 1'b0;
    end else if (vit_rd_active) begin
      vit_rd_pair <= vit_rd_pair + 1'b1;
    end
  end

  // STEP PIPELINE
  reg [SYMBOL_PAIR_W-1:0] vit_y_s1;
  reg vit_step_s1;
  reg vit_first_s1;
  reg vit_decide_s1;
  reg [POS_W-1:0] vit_pos_s1;
  reg vit_last_s1;
  reg vit_step_s2;
  reg vit_first_s2;
  reg vit_decide_s2;
  reg [POS_W-1:0] vit_pos_s2;
  reg vit_last_s2;
  reg vit_step_s3;
  reg vit_first_s3;
  reg vit_decide_s3;
  reg [POS_W-1:0] vit_pos_s3;
  reg vit_last_s3;
  reg vit_step_s4;
  reg vit_first_s4;
  reg vit_decide_s4;
  reg [POS_W-1:0] vit_pos_s4;
  reg vit_last_s4;

  wire [SYMBOL_PAIR_W-1:0] vit_rd_y = vit_buffer[vit_rd_pair*SYMBOL_PAIR_W+:SYMBOL_PAIR_W];

  always @(posedge clk) begin
    vit_y_s1 <= vit_rd_y;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_step_s1   <= 1'b0;
      vit_first_s1  <= 1'b0;
      vit_decide_s1 <= 1'b0;
      vit_pos_s1    <= {POS_W{1'b0}};
      vit_last_s1   <= 1'b0;
      vit_step_s2   <= 1'b0;
      vit_first_s2  <= 1'b0;
      vit_decide_s2 <= 1'b0;
      vit_pos_s2    <= {POS_W{1'b0}};
      vit_last_s2   <= 1'b0;
      vit_step_s3   <= 1'b0;
      vit_first_s3  <= 1'b0;
      vit_decide_s3 <= 1'b0;
      vit_pos_s3    <= {POS_W{1'b0}};
      vit_last_s3   <= 1'b0;
      vit_step_s4   <= 1'b0;
      vit_first_s4  <= 1'b0;
      vit_decide_s4 <= 1'b0;
      vit_pos_s4    <= {POS_W{1'b0}};
      vit_last_s4   <= 1'b0;
    end else begin
      vit_step_s1   <= vit_rd_active;
      vit_first_s1  <= vit_rd_pair == {PAIR_IDX_W{1'b0}};
      vit_decide_s1 <= vit_rd_pos < DECIDE_PAIRS;
      vit_pos_s1    <= vit_rd_pos[POS_W-1:0];
      vit_last_s1   <= vit_rd_last;
      vit_step_s2   <= vit_step_s1;
      vit_first_s2  <= vit_first_s1;
      vit_decide_s2 <= vit_decide_s1;
      vit_pos_s2    <= vit_pos_s1;
      vit_last_s2   <= vit_last_s1;
      vit_step_s3   <= vit_step_s2;
      vit_first_s3  <= vit_first_s2;
      vit_decide_s3 <= vit_decide_s2;
      vit_pos_s3    <= vit_pos_s2;
      vit_last_s3   <= vit_last_s2;
      vit_step_s4   <= vit_step_s3;
      vit_first_s4  <= vit_first_s3;
      vit_decide_s4 <= vit_decide_s3;
      vit_pos_s4    <= vit_pos_s3;
      vit_last_s4   <= vit_last_s3;
    end
  end

  // WINDOW SETTINGS
  // Each setting is taken over with the first step of a window as that step
  // reaches the stage using it. The last steps of the previous window, which
  // may belong to another sector, still run on the old values.
  reg [BRANCHES*IDEAL_W-1:0] vit_ideal_q;
  reg [CRB_VIT_SHIFT_W-1:0] vit_bm_shift_q;
  reg [PATHS-1:0] vit_path_ok_q;

  always @(posedge clk) begin
    if (vit_rd_active && vit_rd_pair == {PAIR_IDX_W{1'b0}}) begin
      vit_ideal_q <= vit_ideal;
    end

    if (vit_step_s1 && vit_first_s1) begin
      vit_bm_shift_q <= vit_bm_shift;
    end

    if (vit_step_s3 && vit_first_s3) begin
      vit_path_ok_q <= vit_path_ok;
    end
  end

  // BRANCH METRICS
  // The first symbol of the pair ends the first branch of the two-step path.
  wire [BRANCHES*CRB_VIT_BM_W-1:0] vit_bm_first_s3;
  wire [BRANCHES*CRB_VIT_BM_W-1:0] vit_bm_second_s3;

  crb_vit_bm u_bm_first (
      .clk         (clk),
      .vit_sample  (vit_y_s1[0+:CRB_EQ_W]),
      .vit_ideal   (vit_ideal_q),
      .vit_bm_shift(vit_bm_shift_q),
      .vit_bm      (vit_bm_first_s3)
  );

  crb_vit_bm u_bm_second (
      .clk         (clk),
      .vit_sample  (vit_y_s1[CRB_EQ_W+:CRB_EQ_W]),
      .vit_ideal   (vit_ideal_q),
      .vit_bm_shift(vit_bm_shift_q),
      .vit_bm      (vit_bm_second_s3)
  );

  // TWO-STEP PATH METRICS
  // Path k into state s leaves state 2k + s[2]. Its first branch is
  // 4k + 2s[2] + s[1] and its second branch is 8k[0] + s.
  reg [PATHS*PAIR_W-1:0] vit_bmp_s4;

  generate
    for (state = 0; state < STATES; state = state + 1) begin : g_state
      for (pred = 0; pred < PREDS; pred = pred + 1) begin : g_pred
        localparam [STATE_W-1:0] S = state;
        localparam [PRED_W-1:0] K = pred;
        localparam FIRST = 4 * K + 2 * S[2] + S[1];
        localparam SECOND = 8 * K[0] + S;

        always @(posedge clk) begin
          vit_bmp_s4[(state*PREDS+pred)*PAIR_W+:PAIR_W] <=
              {1'b0, vit_bm_first_s3[FIRST*CRB_VIT_BM_W+:CRB_VIT_BM_W]} +
              {1'b0, vit_bm_second_s3[SECOND*CRB_VIT_BM_W+:CRB_VIT_BM_W]};
        end
      end
    end
  endgenerate

  // ACS AND DECISION
  crb_vit_acs u_acs (
      .clk        (clk),
      .rst_n      (rst_n),
      .vit_step   (vit_step_s4),
      .vit_first  (vit_first_s4),
      .vit_decide (vit_decide_s4),
      .vit_pos    (vit_pos_s4),
      .vit_last   (vit_last_s4),
      .vit_bmp    (vit_bmp_s4),
      .vit_path_ok(vit_path_ok_q),
      .vit_dec    (vit_dec)
  );

endmodule
