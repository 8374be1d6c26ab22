// Timing lock state of each sector, held from its last beat until its status is posted.
module crb_regs_lock (
    clk,
    rst_n,
    sfe_sb,
    tr_lock,
    sync_done,
    regs_sect_locked
);

  `include "crb_defs.vh"

  localparam QUEUE_W = 4;  // one-beat sectors at the minimum gap keep about ten in flight
  localparam QUEUE_DEPTH = 1 << QUEUE_W;
  localparam [QUEUE_W-1:0] QUEUE_ONE = 1;

  input wire clk;
  input wire rst_n;
  // Only the framing bits of the sideband are read.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CRB_SB_W-1:0] sfe_sb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tr_lock;
  input wire sync_done;
  output wire regs_sect_locked;

  // LAST BEAT
  // Timing recovery clears tr_lock in the clock after a first beat is at the
  // front-end output, so the state is taken one clock after the last beat.
  // A one-beat sector then reports its own state and not that of the sector
  // before it.
  wire regs_sfe_eos = sfe_sb[CRB_SB_VALID] & sfe_sb[CRB_SB_EOS];
  reg  regs_lock_take_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_lock_take_q <= 1'b0;
    end else begin
      regs_lock_take_q <= regs_sfe_eos;
    end
  end

  // LOCK QUEUE
  // Sectors reach sync_done in the order their last beats leave the front
  // end, so the head entry belongs to the sector being posted.
  reg [QUEUE_DEPTH-1:0] regs_lock_queue;
  reg [QUEUE_W-1:0] regs_lock_wr_q;
  reg [QUEUE_W-1:0] regs_lock_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_lock_queue <= {QUEUE_DEPTH{1'b0}};
      regs_lock_wr_q  <= {QUEUE_W{1'b0}};
      regs_lock_rd_q  <= {QUEUE_W{1'b0}};
    end else begin
      if (regs_lock_take_q) begin
        regs_lock_queue[regs_lock_wr_q] <= tr_lock;
        regs_lock_wr_q <= regs_lock_wr_q + QUEUE_ONE;
      end
      if (sync_done) begin
        regs_lock_rd_q <= regs_lock_rd_q + QUEUE_ONE;
      end
    end
  end

  assign regs_sect_locked = regs_lock_queue[regs_lock_rd_q];

endmodule
