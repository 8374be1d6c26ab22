// Control, commit, interrupt, buffer command, sector status and counter registers.
module crb_regs_ctrl (
    clk,
    rst_n,
    regs_dec_addr,
    regs_addr,
    regs_wr_fire,
    regs_wr_bits,
    regs_wr_keep,
    regs_wr_strb,
    regs_ctrl_hit,
    regs_ctrl_rdata,
    regs_commit_apply,
    regs_commit_pending,
    regs_capture_en,
    regs_auto_retry,
    regs_auto_release,
    regs_cmd_valid,
    regs_cmd_op,
    regs_cmd_tag,
    irq,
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
    frc_capt_lock_lost,
    frc_capt_span_overflow,
    frc_span_count,
    sync_done,
    sync_found,
    sync_miss,
    sync_short,
    sync_late,
    sync_replay,
    sync_fault,
    sync_abort,
    sync_tag,
    sync_pos,
    sync_bytes,
    regs_sect_locked,
    tr_freq,
    tr_phase,
    sfe_gain,
    sfe_blw,
    eq_coef
);

  `include "crb_defs.vh"
  `include "crb_regmap.vh"

  localparam COUNT_W = CRB_APB_DATA_W;
  localparam WORD_LSB = $clog2(CRB_APB_STRB_W);
  localparam COEF_INDEX_W = $clog2(CRB_FIR_TAPS);
  localparam COEF_BLOCK_LSB = WORD_LSB + COEF_INDEX_W;
  localparam [CRB_APB_ADDR_W-1:0] COEF_BLOCK_MASK = {CRB_APB_ADDR_W{1'b1}} << COEF_BLOCK_LSB;
  localparam BYTE_W = CRB_APB_DATA_W / CRB_APB_STRB_W;
  localparam CTRL_W = 3;
  localparam [CTRL_W-1:0] CTRL_DEF = 3'b001;  // capture enabled

  // Field positions
  localparam COMMIT_REQ = 0;
  localparam STATUS_COMMIT_PENDING = 0;
  localparam STATUS_DRAINED = 1;
  localparam STATUS_IN_SECTOR = 2;
  localparam STATUS_REPLAY_PENDING = 3;
  localparam STATUS_REPLAYING = 4;
  localparam STATUS_NEXT_TAG_LSB = 8;
  localparam CMD_OP_LSB = 0;
  localparam CMD_TAG_LSB = 8;
  localparam BUF_STATUS_PENDING = 3;
  localparam BUF_STATUS_TAG_LSB = 8;
  localparam BUF_STATUS_LOCK_LOST = 16;
  localparam BUF_STATUS_SPAN_OVERFLOW = 17;
  localparam BUF_STATUS_SPAN_COUNT_LSB = 18;
  localparam SECT_FOUND = 8;
  localparam SECT_MISS = 9;
  localparam SECT_SHORT = 10;
  localparam SECT_LATE = 11;
  localparam SECT_REPLAY = 12;
  localparam SECT_FAULT = 13;
  localparam SECT_LOCKED = 14;
  localparam SECT_ABORT = 15;
  localparam SECT_KINDS_LSB = 16;
  localparam SECT_SPAN_OVERFLOW = SECT_KINDS_LSB + CRB_FAULT_KINDS_W;
  localparam SECT_RETIMED = SECT_SPAN_OVERFLOW + 1;
  localparam SECT_STATUS_W = SECT_RETIMED + 1;

  input wire clk;
  input wire rst_n;
  input wire [CRB_APB_ADDR_W-1:0] regs_dec_addr;
  input wire [CRB_APB_ADDR_W-1:0] regs_addr;
  input wire regs_wr_fire;
  input wire [CRB_APB_DATA_W-1:0] regs_wr_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_APB_DATA_W-1:0] regs_wr_keep;  // shared bus, only the narrow fields here
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CRB_APB_STRB_W-1:0] regs_wr_strb;
  output reg regs_ctrl_hit;
  output reg [CRB_APB_DATA_W-1:0] regs_ctrl_rdata;
  output wire regs_commit_apply;
  output reg regs_commit_pending;
  output wire regs_capture_en;
  output wire regs_auto_retry;
  output wire regs_auto_release;
  output reg regs_cmd_valid;
  output reg [CRB_CMD_OP_W-1:0] regs_cmd_op;
  output reg [CRB_TAG_W-1:0] regs_cmd_tag;
  output reg irq;
  input wire frc_drained;
  input wire frc_replaying;
  input wire frc_late_event;
  input wire frc_in_sector;
  input wire [CRB_TAG_W-1:0] frc_next_tag;
  input wire [CRB_BUF_STATE_W-1:0] frc_buf_state;
  input wire frc_replay_pending;
  input wire [CRB_TAG_W-1:0] frc_buf_tag;
  input wire [CRB_BUF_ERR_W-1:0] frc_buf_err;
  input wire frc_replay_done;
  input wire [CRB_FAULT_KINDS_W-1:0] frc_fault_kinds;
  input wire frc_span_overflow;
  input wire frc_sect_retimed;
  input wire frc_capt_lock_lost;
  input wire frc_capt_span_overflow;
  input wire [CRB_SPAN_COUNT_W-1:0] frc_span_count;
  input wire sync_done;
  input wire sync_found;
  input wire sync_miss;
  input wire sync_short;
  input wire sync_late;
  input wire sync_replay;
  input wire sync_fault;
  input wire sync_abort;
  input wire [CRB_TAG_W-1:0] sync_tag;
  input wire [CRB_SYNC_WIN_W-1:0] sync_pos;
  input wire [CRB_SECTOR_BYTES_W-1:0] sync_bytes;
  input wire regs_sect_locked;
  input wire [CRB_FREQ_W-1:0] tr_freq;
  input wire [CRB_PHASE_ACC_W-1:0] tr_phase;
  input wire [CRB_FE_GAIN_W-1:0] sfe_gain;
  input wire [CRB_FE_BASE_W-1:0] sfe_blw;
  input wire [CRB_FIR_TAPS*CRB_FIR_COEF_W-1:0] eq_coef;

  // WRITE STROBES
  wire regs_wr_ctrl = regs_wr_fire && (regs_addr == CRB_REG_CTRL);
  wire regs_wr_commit = regs_wr_fire && (regs_addr == CRB_REG_COMMIT);
  wire regs_wr_irq_status = regs_wr_fire && (regs_addr == CRB_REG_IRQ_STATUS);
  wire regs_wr_irq_enable = regs_wr_fire && (regs_addr == CRB_REG_IRQ_ENABLE);
  wire regs_wr_buf_cmd = regs_wr_fire && (regs_addr == CRB_REG_BUF_CMD);
  wire regs_wr_buf_err = regs_wr_fire && (regs_addr == CRB_REG_BUF_ERR);

  // CONTROL
  reg [CTRL_W-1:0] regs_ctrl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_ctrl <= CTRL_DEF;
    end else if (regs_wr_ctrl) begin
      regs_ctrl <= (regs_ctrl & regs_wr_keep[CTRL_W-1:0]) | regs_wr_bits[CTRL_W-1:0];
    end
  end

  assign regs_capture_en   = regs_ctrl[CRB_CTRL_CAPTURE_EN];
  assign regs_auto_retry   = regs_ctrl[CRB_CTRL_AUTO_RETRY];
  assign regs_auto_release = regs_ctrl[CRB_CTRL_AUTO_RELEASE];

  // COMMIT
  // A request written in the clock of the copy stays pending for the next one.
  wire regs_commit_request = regs_wr_commit && regs_wr_bits[COMMIT_REQ];
  assign regs_commit_apply = regs_commit_pending && frc_drained && !frc_replaying;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_commit_pending <= 1'b0;
    end else if (regs_commit_request) begin
      regs_commit_pending <= 1'b1;
    end else if (regs_commit_apply) begin
      regs_commit_pending <= 1'b0;
    end
  end

  // BUFFER COMMAND
  // The tag byte reads as zero when its strobe is clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cmd_valid <= 1'b0;
      regs_cmd_op <= {CRB_CMD_OP_W{1'b0}};
      regs_cmd_tag <= {CRB_TAG_W{1'b0}};
    end else begin
      regs_cmd_valid <= regs_wr_buf_cmd && regs_wr_strb[CMD_OP_LSB/BYTE_W];
      if (regs_wr_buf_cmd && regs_wr_strb[CMD_OP_LSB/BYTE_W]) begin
        regs_cmd_op  <= regs_wr_bits[CMD_OP_LSB+:CRB_CMD_OP_W];
        regs_cmd_tag <= regs_wr_bits[CMD_TAG_LSB+:CRB_TAG_W];
      end
    end
  end

  // INTERRUPTS
  reg [CRB_IRQ_W-1:0] regs_irq_status;
  reg [CRB_IRQ_W-1:0] regs_irq_enable;
  reg [CRB_IRQ_W-1:0] regs_irq_set;
  wire regs_cmd_rejected = frc_buf_err[CRB_BUF_ERR_TAG] | frc_buf_err[CRB_BUF_ERR_BUSY];
  wire [CRB_IRQ_W-1:0] regs_irq_clear =
      regs_wr_irq_status ? regs_wr_bits[CRB_IRQ_W-1:0] : {CRB_IRQ_W{1'b0}};

  always @(*) begin
    regs_irq_set = {CRB_IRQ_W{1'b0}};
    regs_irq_set[CRB_IRQ_SECTOR_DONE] = sync_done;
    regs_irq_set[CRB_IRQ_SYNC_MISS] = sync_done && sync_miss;
    regs_irq_set[CRB_IRQ_SHORT] = sync_done && sync_short;
    regs_irq_set[CRB_IRQ_LATE_START] = frc_late_event;
    regs_irq_set[CRB_IRQ_FAULT] = sync_done && sync_fault;
    regs_irq_set[CRB_IRQ_CMD_ERROR] = regs_cmd_rejected;
    regs_irq_set[CRB_IRQ_OVERFLOW] = frc_buf_err[CRB_BUF_ERR_OVERFLOW];
    regs_irq_set[CRB_IRQ_REPLAY_DONE] = frc_replay_done;
    regs_irq_set[CRB_IRQ_LOCK_LOST] = sync_done && frc_fault_kinds[CRB_FAULT_LOL];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_irq_status <= {CRB_IRQ_W{1'b0}};
      regs_irq_enable <= {CRB_IRQ_W{1'b0}};
      irq <= 1'b0;
    end else begin
      regs_irq_status <= (regs_irq_status & ~regs_irq_clear) | regs_irq_set;
      if (regs_wr_irq_enable) begin
        regs_irq_enable <= (regs_irq_enable & regs_wr_keep[CRB_IRQ_W-1:0]) |
            regs_wr_bits[CRB_IRQ_W-1:0];
      end
      irq <= |(regs_irq_status & regs_irq_enable);
    end
  end

  // BUFFER ERRORS
  reg [CRB_BUF_ERR_W-1:0] regs_buf_err;
  wire [CRB_BUF_ERR_W-1:0] regs_buf_err_clear =
      regs_wr_buf_err ? regs_wr_bits[CRB_BUF_ERR_W-1:0] : {CRB_BUF_ERR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_buf_err <= {CRB_BUF_ERR_W{1'b0}};
    end else begin
      regs_buf_err <= (regs_buf_err & ~regs_buf_err_clear) | frc_buf_err;
    end
  end

  // SECTOR STATUS
  reg [SECT_STATUS_W-1:0] regs_sect_status;
  reg [CRB_SYNC_WIN_W-1:0] regs_sect_sync_pos;
  reg [CRB_SECTOR_BYTES_W-1:0] regs_sect_bytes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_sect_status <= {SECT_STATUS_W{1'b0}};
      regs_sect_sync_pos <= {CRB_SYNC_WIN_W{1'b0}};
      regs_sect_bytes <= {CRB_SECTOR_BYTES_W{1'b0}};
    end else if (sync_done) begin
      regs_sect_status <= {SECT_STATUS_W{1'b0}};
      regs_sect_status[CRB_TAG_W-1:0] <= sync_tag;
      regs_sect_status[SECT_FOUND] <= sync_found;
      regs_sect_status[SECT_MISS] <= sync_miss;
      regs_sect_status[SECT_SHORT] <= sync_short;
      regs_sect_status[SECT_LATE] <= sync_late;
      regs_sect_status[SECT_REPLAY] <= sync_replay;
      regs_sect_status[SECT_FAULT] <= sync_fault;
      regs_sect_status[SECT_LOCKED] <= regs_sect_locked;
      regs_sect_status[SECT_ABORT] <= sync_abort;
      regs_sect_status[SECT_KINDS_LSB+:CRB_FAULT_KINDS_W] <= frc_fault_kinds;
      regs_sect_status[SECT_SPAN_OVERFLOW] <= frc_span_overflow;
      regs_sect_status[SECT_RETIMED] <= frc_sect_retimed;
      regs_sect_sync_pos <= sync_pos;
      regs_sect_bytes <= sync_bytes;
    end
  end

  // COUNTERS
  reg [COUNT_W-1:0] regs_cnt_sectors;
  reg [COUNT_W-1:0] regs_cnt_sync_miss;
  reg [COUNT_W-1:0] regs_cnt_short;
  reg [COUNT_W-1:0] regs_cnt_late;
  reg [COUNT_W-1:0] regs_cnt_fault;
  reg [COUNT_W-1:0] regs_cnt_replay;
  reg [COUNT_W-1:0] regs_cnt_cmd_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_cnt_sectors <= {COUNT_W{1'b0}};
      regs_cnt_sync_miss <= {COUNT_W{1'b0}};
      regs_cnt_short <= {COUNT_W{1'b0}};
      regs_cnt_late <= {COUNT_W{1'b0}};
      regs_cnt_fault <= {COUNT_W{1'b0}};
      regs_cnt_replay <= {COUNT_W{1'b0}};
      regs_cnt_cmd_err <= {COUNT_W{1'b0}};
    end else begin
      if (sync_done) begin
        regs_cnt_sectors <= regs_cnt_sectors + 1'b1;
      end
      if (sync_done && sync_miss) begin
        regs_cnt_sync_miss <= regs_cnt_sync_miss + 1'b1;
      end
      if (sync_done && sync_short) begin
        regs_cnt_short <= regs_cnt_short + 1'b1;
      end
      if (frc_late_event) begin
        regs_cnt_late <= regs_cnt_late + 1'b1;
      end
      if (sync_done && sync_fault) begin
        regs_cnt_fault <= regs_cnt_fault + 1'b1;
      end
      if (frc_replay_done) begin
        regs_cnt_replay <= regs_cnt_replay + 1'b1;
      end
      if (regs_cmd_rejected) begin
        regs_cnt_cmd_err <= regs_cnt_cmd_err + 1'b1;
      end
    end
  end

  // ADDRESS DECODE
  wire regs_coef_dec_hit =
      ((regs_dec_addr & COEF_BLOCK_MASK) == CRB_REG_RB_COEF0) &&
      (regs_dec_addr[COEF_BLOCK_LSB-1:WORD_LSB] < CRB_FIR_TAPS);
  wire regs_coef_hit =
      ((regs_addr & COEF_BLOCK_MASK) == CRB_REG_RB_COEF0) &&
      (regs_addr[COEF_BLOCK_LSB-1:WORD_LSB] < CRB_FIR_TAPS);
  wire [COEF_INDEX_W-1:0] regs_coef_index = regs_addr[COEF_BLOCK_LSB-1:WORD_LSB];

  always @(*) begin
    case (regs_dec_addr)
      CRB_REG_ID, CRB_REG_CTRL, CRB_REG_COMMIT, CRB_REG_STATUS, CRB_REG_IRQ_STATUS,
      CRB_REG_IRQ_ENABLE, CRB_REG_BUF_CMD, CRB_REG_BUF_STATUS, CRB_REG_BUF_ERR,
      CRB_REG_SECT_STATUS, CRB_REG_SECT_SYNC_POS, CRB_REG_SECT_BYTES,
      CRB_REG_CNT_SECTORS, CRB_REG_CNT_SYNC_MISS, CRB_REG_CNT_SHORT, CRB_REG_CNT_LATE_START,
      CRB_REG_CNT_FAULT, CRB_REG_CNT_REPLAY, CRB_REG_CNT_CMD_ERR,
      CRB_REG_RB_GAIN, CRB_REG_RB_FREQ, CRB_REG_RB_PHASE, CRB_REG_RB_BASELINE:
      regs_ctrl_hit = 1'b1;
      default: regs_ctrl_hit = regs_coef_dec_hit;
    endcase
  end

  // READ MUX
  always @(*) begin
    regs_ctrl_rdata = {CRB_APB_DATA_W{1'b0}};
    case (regs_addr)
      CRB_REG_ID: regs_ctrl_rdata = CRB_ID_VALUE;
      CRB_REG_CTRL: regs_ctrl_rdata[CTRL_W-1:0] = regs_ctrl;
      CRB_REG_COMMIT: regs_ctrl_rdata[COMMIT_REQ] = regs_commit_pending;
      CRB_REG_STATUS: begin
        regs_ctrl_rdata[STATUS_COMMIT_PENDING] = regs_commit_pending;
        regs_ctrl_rdata[STATUS_DRAINED] = frc_drained;
        regs_ctrl_rdata[STATUS_IN_SECTOR] = frc_in_sector;
        regs_ctrl_rdata[STATUS_REPLAY_PENDING] = frc_replay_pending;
        regs_ctrl_rdata[STATUS_REPLAYING] = frc_replaying;
        regs_ctrl_rdata[STATUS_NEXT_TAG_LSB+:CRB_TAG_W] = frc_next_tag;
      end
      CRB_REG_IRQ_STATUS: regs_ctrl_rdata[CRB_IRQ_W-1:0] = regs_irq_status;
      CRB_REG_IRQ_ENABLE: regs_ctrl_rdata[CRB_IRQ_W-1:0] = regs_irq_enable;
      CRB_REG_BUF_STATUS: begin
        regs_ctrl_rdata[CRB_BUF_STATE_W-1:0] = frc_buf_state;
        regs_ctrl_rdata[BUF_STATUS_PENDING] = frc_replay_pending;
        regs_ctrl_rdata[BUF_STATUS_TAG_LSB+:CRB_TAG_W] = frc_buf_tag;
        regs_ctrl_rdata[BUF_STATUS_LOCK_LOST] = frc_capt_lock_lost;
        regs_ctrl_rdata[BUF_STATUS_SPAN_OVERFLOW] = frc_capt_span_overflow;
        regs_ctrl_rdata[BUF_STATUS_SPAN_COUNT_LSB+:CRB_SPAN_COUNT_W] = frc_span_count;
      end
      CRB_REG_BUF_ERR: regs_ctrl_rdata[CRB_BUF_ERR_W-1:0] = regs_buf_err;
      CRB_REG_SECT_STATUS: regs_ctrl_rdata[SECT_STATUS_W-1:0] = regs_sect_status;
      CRB_REG_SECT_SYNC_POS: regs_ctrl_rdata[CRB_SYNC_WIN_W-1:0] = regs_sect_sync_pos;
      CRB_REG_SECT_BYTES: regs_ctrl_rdata[CRB_SECTOR_BYTES_W-1:0] = regs_sect_bytes;
      CRB_REG_CNT_SECTORS: regs_ctrl_rdata = regs_cnt_sectors;
      CRB_REG_CNT_SYNC_MISS: regs_ctrl_rdata = regs_cnt_sync_miss;
      CRB_REG_CNT_SHORT: regs_ctrl_rdata = regs_cnt_short;
      CRB_REG_CNT_LATE_START: regs_ctrl_rdata = regs_cnt_late;
      CRB_REG_CNT_FAULT: regs_ctrl_rdata = regs_cnt_fault;
      CRB_REG_CNT_REPLAY: regs_ctrl_rdata = regs_cnt_replay;
      CRB_REG_CNT_CMD_ERR: regs_ctrl_rdata = regs_cnt_cmd_err;
      CRB_REG_RB_GAIN: regs_ctrl_rdata[CRB_FE_GAIN_W-1:0] = sfe_gain;
      CRB_REG_RB_FREQ: regs_ctrl_rdata[CRB_FREQ_W-1:0] = tr_freq;
      CRB_REG_RB_PHASE: regs_ctrl_rdata[CRB_PHASE_ACC_W-1:0] = tr_phase;
      CRB_REG_RB_BASELINE: regs_ctrl_rdata[CRB_FE_BASE_W-1:0] = sfe_blw;
      default: begin
        if (regs_coef_hit) begin
          regs_ctrl_rdata[CRB_FIR_COEF_W-1:0] =
              eq_coef[regs_coef_index*CRB_FIR_COEF_W+:CRB_FIR_COEF_W];
        end
      end
    endcase
  end

endmodule
