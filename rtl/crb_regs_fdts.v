// Shadow and active copies of the tentative detector plane and map tables.
module crb_regs_fdts (
    clk,
    rst_n,
    regs_dec_addr,
    regs_addr,
    regs_wr_fire,
    regs_wr_word,
    regs_commit_apply,
    regs_fdts_hit,
    regs_fdts_rdata,
    regs_fdts_trit,
    regs_fdts_base,
    regs_fdts_fb,
    regs_fdts_code,
    regs_fdts_ctx
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"
  `include "crb_fdts_defaults.vh"

  // TABLE GEOMETRY
  localparam TRIT_BUS_W = CRB_FDTS_PLANES * CRB_FDTS_TRIT_W;
  localparam BASE_BUS_W = CRB_FDTS_PLANES * CRB_FDTS_BASE_W;
  localparam FB_BUS_W = CRB_FDTS_PLANES * CRB_FDTS_FB_TAPS * CRB_FDTS_FB_W;
  localparam CODE_BUS_W = CRB_FDTS_TERMS * CRB_FDTS_CODE_W;
  localparam CTX_BUS_W = CRB_FDTS_TERMS * CRB_FDTS_CTX;
  localparam PLANE_LSB = $clog2(CRB_REG_FDTS_PLANE_STRIDE);
  localparam PLANE_INDEX_W = $clog2(CRB_FDTS_PLANES);
  localparam PLANE_BLOCK_LSB = PLANE_LSB + PLANE_INDEX_W;
  localparam TERM_LSB = $clog2(CRB_REG_FDTS_MAP_STRIDE);
  localparam TERM_INDEX_W = $clog2(CRB_FDTS_TERMS);
  localparam TERM_BLOCK_LSB = TERM_LSB + TERM_INDEX_W;
  localparam WORD_LSB = $clog2(CRB_APB_STRB_W);
  localparam PLANE_FIELD_W = PLANE_LSB - WORD_LSB;
  localparam TERM_FIELD_W = TERM_LSB - WORD_LSB;
  localparam [CRB_APB_ADDR_W-1:0] PLANE_BLOCK_MASK = {CRB_APB_ADDR_W{1'b1}} << PLANE_BLOCK_LSB;
  localparam [CRB_APB_ADDR_W-1:0] TERM_BLOCK_MASK = {CRB_APB_ADDR_W{1'b1}} << TERM_BLOCK_LSB;

  // Word order inside a plane block and a term block
  localparam [PLANE_FIELD_W-1:0] FIELD_TRIT = 0;
  localparam [PLANE_FIELD_W-1:0] FIELD_BASE = 1;
  localparam [PLANE_FIELD_W-1:0] FIELD_FB0 = 2;
  localparam [PLANE_FIELD_W-1:0] FIELD_FB2 = FIELD_FB0 + CRB_FDTS_FB_TAPS - 1;
  localparam [TERM_FIELD_W-1:0] FIELD_CODE = 0;
  localparam [TERM_FIELD_W-1:0] FIELD_CTX = 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_APB_ADDR_W-1:0] regs_dec_addr;
  input wire [CRB_APB_ADDR_W-1:0] regs_addr;
  input wire regs_wr_fire;
  input wire [CRB_APB_DATA_W-1:0] regs_wr_word;  // written bytes merged into the old value
  input wire regs_commit_apply;
  output wire regs_fdts_hit;
  output reg [CRB_APB_DATA_W-1:0] regs_fdts_rdata;
  output reg [TRIT_BUS_W-1:0] regs_fdts_trit;
  output reg [BASE_BUS_W-1:0] regs_fdts_base;
  output reg [FB_BUS_W-1:0] regs_fdts_fb;
  output reg [CODE_BUS_W-1:0] regs_fdts_code;
  output reg [CTX_BUS_W-1:0] regs_fdts_ctx;

  reg [TRIT_BUS_W-1:0] regs_fdts_trit_shadow;
  reg [BASE_BUS_W-1:0] regs_fdts_base_shadow;
  reg [FB_BUS_W-1:0] regs_fdts_fb_shadow;
  reg [CODE_BUS_W-1:0] regs_fdts_code_shadow;
  reg [CTX_BUS_W-1:0] regs_fdts_ctx_shadow;

  // ADDRESS DECODE
  // Offsets 0x14 to 0x1C of a plane block are unmapped.
  wire [PLANE_FIELD_W-1:0] regs_dec_plane_field = regs_dec_addr[PLANE_LSB-1:WORD_LSB];
  wire regs_dec_plane_hit =
      ((regs_dec_addr & PLANE_BLOCK_MASK) == CRB_REG_FDTS_PLANE0) &&
      (regs_dec_plane_field <= FIELD_FB2);
  wire regs_dec_term_hit = (regs_dec_addr & TERM_BLOCK_MASK) == CRB_REG_FDTS_MAP0;
  assign regs_fdts_hit = regs_dec_plane_hit | regs_dec_term_hit;

  wire [PLANE_INDEX_W-1:0] regs_plane = regs_addr[PLANE_LSB+:PLANE_INDEX_W];
  wire [PLANE_FIELD_W-1:0] regs_plane_field = regs_addr[PLANE_LSB-1:WORD_LSB];
  wire regs_plane_block = (regs_addr & PLANE_BLOCK_MASK) == CRB_REG_FDTS_PLANE0;
  wire [TERM_INDEX_W-1:0] regs_term = regs_addr[TERM_LSB+:TERM_INDEX_W];
  wire [TERM_FIELD_W-1:0] regs_term_field = regs_addr[TERM_LSB-1:WORD_LSB];
  wire regs_term_block = (regs_addr & TERM_BLOCK_MASK) == CRB_REG_FDTS_MAP0;

  wire regs_trit_sel = regs_plane_block && (regs_plane_field == FIELD_TRIT);
  wire regs_base_sel = regs_plane_block && (regs_plane_field == FIELD_BASE);
  wire regs_fb_sel = regs_plane_block && (regs_plane_field >= FIELD_FB0) &&
      (regs_plane_field <= FIELD_FB2);
  wire regs_code_sel = regs_term_block && (regs_term_field == FIELD_CODE);
  wire regs_ctx_sel = regs_term_block && (regs_term_field == FIELD_CTX);

  // Plane p coefficient k sits at word 3p+k of the coefficient bus.
  localparam FB_WORD_W = $clog2(CRB_FDTS_PLANES * CRB_FDTS_FB_TAPS);
  wire [FB_WORD_W-1:0] regs_fb_tap = {
    {(FB_WORD_W - PLANE_FIELD_W) {1'b0}}, regs_plane_field - FIELD_FB0
  };
  wire [FB_WORD_W-1:0] regs_fb_word = regs_plane * CRB_FDTS_FB_TAPS + regs_fb_tap;

  wire [CRB_FDTS_TRIT_W-1:0] regs_trit_word =
      regs_fdts_trit_shadow[regs_plane*CRB_FDTS_TRIT_W+:CRB_FDTS_TRIT_W];
  wire [CRB_FDTS_BASE_W-1:0] regs_base_word =
      regs_fdts_base_shadow[regs_plane*CRB_FDTS_BASE_W+:CRB_FDTS_BASE_W];
  wire [CRB_FDTS_FB_W-1:0] regs_fb_word_value =
      regs_fdts_fb_shadow[regs_fb_word*CRB_FDTS_FB_W+:CRB_FDTS_FB_W];
  wire [CRB_FDTS_CODE_W-1:0] regs_code_word =
      regs_fdts_code_shadow[regs_term*CRB_FDTS_CODE_W+:CRB_FDTS_CODE_W];
  wire [CRB_FDTS_CTX-1:0] regs_ctx_word =
      regs_fdts_ctx_shadow[regs_term*CRB_FDTS_CTX+:CRB_FDTS_CTX];

  // READ MUX
  always @(*) begin
    regs_fdts_rdata = {CRB_APB_DATA_W{1'b0}};
    if (regs_trit_sel) begin
      regs_fdts_rdata[CRB_FDTS_TRIT_W-1:0] = regs_trit_word;
    end
    if (regs_base_sel) begin
      regs_fdts_rdata[CRB_FDTS_BASE_W-1:0] = regs_base_word;
    end
    if (regs_fb_sel) begin
      regs_fdts_rdata[CRB_FDTS_FB_W-1:0] = regs_fb_word_value;
    end
    if (regs_code_sel) begin
      regs_fdts_rdata[CRB_FDTS_CODE_W-1:0] = regs_code_word;
    end
    if (regs_ctx_sel) begin
      regs_fdts_rdata[CRB_FDTS_CTX-1:0] = regs_ctx_word;
    end
  end

  // SHADOW WRITES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fdts_trit_shadow <= CRB_FDTS_DEF_TRIT;
      regs_fdts_base_shadow <= CRB_FDTS_DEF_BASE;
      regs_fdts_fb_shadow   <= CRB_FDTS_DEF_FB;
      regs_fdts_code_shadow <= CRB_FDTS_DEF_CODE;
      regs_fdts_ctx_shadow  <= CRB_FDTS_DEF_CTX;
    end else if (regs_wr_fire) begin
      if (regs_trit_sel) begin
        regs_fdts_trit_shadow[regs_plane*CRB_FDTS_TRIT_W+:CRB_FDTS_TRIT_W] <= regs_wr_word[CRB_FDTS_TRIT_W-1:0];
      end
      if (regs_base_sel) begin
        regs_fdts_base_shadow[regs_plane*CRB_FDTS_BASE_W+:CRB_FDTS_BASE_W] <= regs_wr_word[CRB_FDTS_BASE_W-1:0];
      end
      if (regs_fb_sel) begin
        regs_fdts_fb_shadow[regs_fb_word*CRB_FDTS_FB_W+:CRB_FDTS_FB_W] <= regs_wr_word[CRB_FDTS_FB_W-1:0];
      end
      if (regs_code_sel) begin
        regs_fdts_code_shadow[regs_term*CRB_FDTS_CODE_W+:CRB_FDTS_CODE_W] <= regs_wr_word[CRB_FDTS_CODE_W-1:0];
      end
      if (regs_ctx_sel) begin
        regs_fdts_ctx_shadow[regs_term*CRB_FDTS_CTX+:CRB_FDTS_CTX] <= regs_wr_word[CRB_FDTS_CTX-1:0];
      end
    end
  end

  // ACTIVE COPY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_fdts_trit <= CRB_FDTS_DEF_TRIT;
      regs_fdts_base <= CRB_FDTS_DEF_BASE;
      regs_fdts_fb   <= CRB_FDTS_DEF_FB;
      regs_fdts_code <= CRB_FDTS_DEF_CODE;
      regs_fdts_ctx  <= CRB_FDTS_DEF_CTX;
    end else if (regs_commit_apply) begin
      regs_fdts_trit <= regs_fdts_trit_shadow;
      regs_fdts_base <= regs_fdts_base_shadow;
      regs_fdts_fb   <= regs_fdts_fb_shadow;
      regs_fdts_code <= regs_fdts_code_shadow;
      regs_fdts_ctx  <= regs_fdts_ctx_shadow;
    end
  end

endmodule
