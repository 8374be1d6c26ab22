// Eight-state windowed Viterbi main detector, eight symbols per clock.
module crb_vit #(
    parameter ENGINES = 8  // fewer cannot keep pace and are for layout trials only
) (
    clk,
    rst_n,
    eq_data,
    eq_sb,
    frc_lol_erase,
    regs_eq_target,
    regs_vit_mask,
    regs_vit_bm_shift,
    regs_erase_guard,
    regs_alt_erase_guard,
    vit_bits,
    vit_erase,
    vit_sb
);

  `include "crb_defs.vh"

  localparam STATES = CRB_VIT_STATES;
  localparam STATE_W = $clog2(STATES);
  localparam PREDS = 4;
  localparam PRED_W = $clog2(PREDS);
  localparam PATHS = STATES * PREDS;
  localparam BRANCHES = 2 * STATES;
  localparam IDEAL_W = CRB_TARGET_W + $clog2(CRB_TARGET_TAPS);  // sum of the taps
  localparam ENGINE_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;
  localparam integer ENGINE_LAST_I = ENGINES - 1;
  localparam [ENGINE_W-1:0] ENGINE_LAST = ENGINE_LAST_I[ENGINE_W-1:0];
  localparam PHASE_W = $clog2(CRB_VIT_WIN_DECIDE / CRB_LANES);  // beat within the decided symbols
  localparam integer WARM_PHASE_I = (CRB_VIT_WIN_DECIDE - CRB_VIT_WIN_WARM) / CRB_LANES;
  localparam integer WARM_BEATS_I = CRB_VIT_WIN_WARM / CRB_LANES;
  localparam [PHASE_W-1:0] WARM_PHASE = WARM_PHASE_I[PHASE_W-1:0];
  localparam [CRB_GUARD_W-1:0] WARM_BEATS = WARM_BEATS_I[CRB_GUARD_W-1:0];
  localparam [CRB_GUARD_W-1:0] INDEX_MAX = {CRB_GUARD_W{1'b1}};
  localparam DELAY_STAGES = CRB_VIT_LATENCY - 2;  // between the input and output registers

  input wire clk;
  input wire rst_n;
  input wire [CRB_EQ_BUS_W-1:0] eq_data;
  input wire [CRB_SB_W-1:0] eq_sb;
  input wire frc_lol_erase;  // loss of lock declared with this beat at the front-end output
  input wire [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] regs_eq_target;
  input wire [CRB_VIT_MASK_W-1:0] regs_vit_mask;
  input wire [CRB_VIT_SHIFT_W-1:0] regs_vit_bm_shift;
  input wire [CRB_GUARD_W-1:0] regs_erase_guard;
  input wire [CRB_GUARD_W-1:0] regs_alt_erase_guard;
  output wire [CRB_LANES-1:0] vit_bits;
  output wire [CRB_LANES-1:0] vit_erase;
  output wire [CRB_SB_W-1:0] vit_sb;

  genvar branch;
  genvar state;
  genvar pred;
  genvar engine;

  // INPUT REGISTER
  reg [CRB_EQ_BUS_W-1:0] vit_y_s1;
  reg [CRB_SB_W-1:0] vit_sb_s1;
  reg vit_lol_s1;

  always @(posedge clk) begin
    vit_y_s1 <= eq_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_sb_s1  <= {CRB_SB_W{1'b0}};
      vit_lol_s1 <= 1'b0;
    end else begin
      vit_sb_s1  <= eq_sb;
      vit_lol_s1 <= frc_lol_erase;
    end
  end

  // SECTOR SETTINGS
  // A sector runs on the settings present with its first beat. Engines and
  // the erasure marking take them from here.
  wire vit_sos_in = eq_sb[CRB_SB_VALID] & eq_sb[CRB_SB_SOS];
  reg [CRB_TARGET_TAPS*CRB_TARGET_W-1:0] vit_target_q;
  reg [CRB_VIT_MASK_W-1:0] vit_mask_q;
  reg [CRB_VIT_SHIFT_W-1:0] vit_bm_shift_q;
  reg [CRB_GUARD_W-1:0] vit_guard_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_target_q   <= {CRB_TARGET_TAPS * CRB_TARGET_W{1'b0}};
      vit_mask_q     <= {CRB_VIT_MASK_W{1'b0}};
      vit_bm_shift_q <= {CRB_VIT_SHIFT_W{1'b0}};
      vit_guard_q    <= {CRB_GUARD_W{1'b0}};
    end else if (vit_sos_in) begin
      vit_target_q   <= regs_eq_target;
      vit_mask_q     <= regs_vit_mask;
      vit_bm_shift_q <= regs_vit_bm_shift;
      vit_guard_q    <= eq_sb[CRB_SB_REPLAY] ? regs_alt_erase_guard : regs_erase_guard;
    end
  end

  // IDEAL SAMPLES AND PATH ENABLES
  // Branch bit k is the symbol k steps back. Both tables are ready one clock
  // after the first beat reaches the engines, which is when the first window
  // reads them.
  wire [CRB_TARGET_W-1:0] vit_f0 = vit_target_q[0*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] vit_f1 = vit_target_q[1*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] vit_f2 = vit_target_q[2*CRB_TARGET_W+:CRB_TARGET_W];
  wire [CRB_TARGET_W-1:0] vit_f3 = vit_target_q[3*CRB_TARGET_W+:CRB_TARGET_W];
  wire [IDEAL_W-1:0] vit_t0 = {{(IDEAL_W - CRB_TARGET_W) {vit_f0[CRB_TARGET_W-1]}}, vit_f0};
  wire [IDEAL_W-1:0] vit_t1 = {{(IDEAL_W - CRB_TARGET_W) {vit_f1[CRB_TARGET_W-1]}}, vit_f1};
  wire [IDEAL_W-1:0] vit_t2 = {{(IDEAL_W - CRB_TARGET_W) {vit_f2[CRB_TARGET_W-1]}}, vit_f2};
  wire [IDEAL_W-1:0] vit_t3 = {{(IDEAL_W - CRB_TARGET_W) {vit_f3[CRB_TARGET_W-1]}}, vit_f3};
  reg [BRANCHES*IDEAL_W-1:0] vit_ideal_q;
  reg [PATHS-1:0] vit_path_ok_q;

  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : g_ideal
      localparam [CRB_TARGET_TAPS-1:0] BITS = branch;

      always @(posedge clk) begin
        vit_ideal_q[branch*IDEAL_W+:IDEAL_W] <= (BITS[0] ? vit_t0 : -vit_t0) +
                                                (BITS[1] ? vit_t1 : -vit_t1) +
                                                (BITS[2] ? vit_t2 : -vit_t2) +
                                                (BITS[3] ? vit_t3 : -vit_t3);
      end
    end

    for (state = 0; state < STATES; state = state + 1) begin : g_state
      for (pred = 0; pred < PREDS; pred = pred + 1) begin : g_pred
        localparam [STATE_W-1:0] S = state;
        localparam [PRED_W-1:0] K = pred;
        localparam FIRST = 4 * K + 2 * S[2] + S[1];
        localparam SECOND = 8 * K[0] + S;

        always @(posedge clk) begin
          vit_path_ok_q[state*PREDS+pred] <= vit_mask_q[FIRST] & vit_mask_q[SECOND];
        end
      end
    end
  endgenerate

  // WINDOW ROTATION
  // Window w takes its first beat 8w-4 (beat 0 for window 0) and goes to the
  // engine under the pointer. The pointer only moves on beat 8w, once the
  // window is known to decide something, so a window begun in the last warm-up
  // of a sector does not cost the next sector an engine.
  wire vit_valid_s1 = vit_sb_s1[CRB_SB_VALID];
  wire vit_sos_s1 = vit_sb_s1[CRB_SB_SOS];
  reg [PHASE_W-1:0] vit_phase_q;
  reg [CRB_GUARD_W-1:0] vit_index_q;
  reg [ENGINE_W-1:0] vit_ptr_q;

  wire [PHASE_W-1:0] vit_phase_s1 = vit_sos_s1 ? {PHASE_W{1'b0}} : vit_phase_q + 1'b1;
  wire [CRB_GUARD_W-1:0] vit_index_s1 = vit_sos_s1 ? {CRB_GUARD_W{1'b0}} :
                                        (vit_index_q == INDEX_MAX) ? INDEX_MAX : vit_index_q + 1'b1;
  wire vit_assign_s1 = vit_valid_s1 &
                       (vit_sos_s1 | ((vit_phase_s1 == WARM_PHASE) & (vit_index_s1 >= WARM_BEATS)));
  wire vit_advance_s1 = vit_valid_s1 & (vit_phase_s1 == {PHASE_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_phase_q <= {PHASE_W{1'b0}};
      vit_index_q <= {CRB_GUARD_W{1'b0}};
      vit_ptr_q   <= {ENGINE_W{1'b0}};
    end else begin
      if (vit_valid_s1) begin
        vit_phase_q <= vit_phase_s1;
        vit_index_q <= vit_index_s1;
      end

      if (vit_advance_s1) begin
        vit_ptr_q <= (vit_ptr_q == ENGINE_LAST) ? {ENGINE_W{1'b0}} : vit_ptr_q + 1'b1;
      end
    end
  end

  // ENGINES
  wire [ENGINES-1:0] vit_start;
  wire [ENGINES*CRB_VIT_WIN_DECIDE-1:0] vit_dec;

  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_engine
      assign vit_start[engine] = vit_assign_s1 & (vit_ptr_q == engine);

      crb_vit_engine u_engine (
          .clk         (clk),
          .rst_n       (rst_n),
          .vit_start   (vit_start[engine]),
          .vit_window0 (vit_sos_s1),
          .vit_beat    (vit_y_s1),
          .vit_beat_eos(vit_sb_s1[CRB_SB_EOS]),
          .vit_ideal   (vit_ideal_q),
          .vit_path_ok (vit_path_ok_q),
          .vit_bm_shift(vit_bm_shift_q),
          .vit_dec     (vit_dec[engine*CRB_VIT_WIN_DECIDE+:CRB_VIT_WIN_DECIDE])
      );
    end
  endgenerate

  // SIDEBAND AND ERASURES
  wire [CRB_SB_W-1:0] vit_sb_dly;
  wire vit_erase_dly;

  crb_vit_erase #(
      .STAGES(DELAY_STAGES)
  ) u_erase (
      .clk          (clk),
      .rst_n        (rst_n),
      .vit_sb_s1    (vit_sb_s1),
      .vit_index_s1 (vit_index_s1),
      .vit_lol_s1   (vit_lol_s1),
      .vit_guard    (vit_guard_q),
      .vit_sb_dly   (vit_sb_dly),
      .vit_erase_dly(vit_erase_dly)
  );

  // OUTPUT SELECT
  // The output side repeats the input pointer moves, so the beat leaving
  // reads the engine that decided its window.
  wire vit_valid_dly = vit_sb_dly[CRB_SB_VALID];
  reg [PHASE_W-1:0] vit_out_phase_q;
  reg [ENGINE_W-1:0] vit_out_ptr_q;
  reg [ENGINE_W-1:0] vit_out_engine_q;
  reg [CRB_LANES-1:0] vit_bits_q;
  reg [CRB_LANES-1:0] vit_erase_q;
  reg [CRB_SB_W-1:0] vit_sb_q;

  wire [PHASE_W-1:0] vit_out_phase = vit_sb_dly[CRB_SB_SOS] ? {PHASE_W{1'b0}} : vit_out_phase_q + 1'b1;
  wire vit_out_advance = vit_valid_dly & (vit_out_phase == {PHASE_W{1'b0}});
  wire [ENGINE_W-1:0] vit_out_engine = vit_out_advance ? vit_out_ptr_q : vit_out_engine_q;
  wire [CRB_VIT_WIN_DECIDE-1:0] vit_out_window = vit_dec[vit_out_engine*CRB_VIT_WIN_DECIDE+:CRB_VIT_WIN_DECIDE];
  wire [CRB_LANES-1:0] vit_out_bits = vit_out_window[vit_out_phase*CRB_LANES+:CRB_LANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_out_phase_q  <= {PHASE_W{1'b0}};
      vit_out_ptr_q    <= {ENGINE_W{1'b0}};
      vit_out_engine_q <= {ENGINE_W{1'b0}};
      vit_bits_q       <= {CRB_LANES{1'b0}};
      vit_erase_q      <= {CRB_LANES{1'b0}};
      vit_sb_q         <= {CRB_SB_W{1'b0}};
    end else begin
      if (vit_valid_dly) begin
        vit_out_phase_q  <= vit_out_phase;
        vit_out_engine_q <= vit_out_engine;
      end

      if (vit_out_advance) begin
        vit_out_ptr_q <= (vit_out_ptr_q == ENGINE_LAST) ? {ENGINE_W{1'b0}} : vit_out_ptr_q + 1'b1;
      end

      vit_bits_q  <= vit_valid_dly ? vit_out_bits : {CRB_LANES{1'b0}};
      vit_erase_q <= {CRB_LANES{vit_valid_dly & vit_erase_dly}};
      vit_sb_q    <= vit_sb_dly;
    end
  end

  assign vit_bits  = vit_bits_q;
  assign vit_erase = vit_erase_q;
  assign vit_sb    = vit_sb_q;

endmodule
