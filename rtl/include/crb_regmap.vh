// Cranesbill-RDC register offsets and reset values.

// CONTROL AND STATUS
localparam [11:0] CRB_REG_ID            = 12'h000;
localparam [11:0] CRB_REG_CTRL          = 12'h004;
localparam [11:0] CRB_REG_COMMIT        = 12'h008;
localparam [11:0] CRB_REG_STATUS        = 12'h00C;
localparam [11:0] CRB_REG_IRQ_STATUS    = 12'h010;
localparam [11:0] CRB_REG_IRQ_ENABLE    = 12'h014;
localparam [11:0] CRB_REG_BUF_CMD       = 12'h018;
localparam [11:0] CRB_REG_BUF_STATUS    = 12'h01C;
localparam [11:0] CRB_REG_BUF_ERR       = 12'h020;
localparam [11:0] CRB_REG_SECT_STATUS   = 12'h024;
localparam [11:0] CRB_REG_SECT_SYNC_POS = 12'h028;
localparam [11:0] CRB_REG_SECT_BYTES    = 12'h02C;
localparam [11:0] CRB_REG_CNT_SECTORS   = 12'h030;
localparam [11:0] CRB_REG_CNT_SYNC_MISS = 12'h034;
localparam [11:0] CRB_REG_CNT_SHORT     = 12'h038;
localparam [11:0] CRB_REG_CNT_LATE      = 12'h03C;
localparam [11:0] CRB_REG_CNT_FAULT     = 12'h040;
localparam [11:0] CRB_REG_CNT_REPLAY    = 12'h044;
localparam [11:0] CRB_REG_CNT_CMD_ERR   = 12'h048;
localparam [11:0] CRB_REG_RB_GAIN       = 12'h060;
localparam [11:0] CRB_REG_RB_FREQ       = 12'h064;
localparam [11:0] CRB_REG_RB_PHASE      = 12'h068;
localparam [11:0] CRB_REG_RB_BASELINE   = 12'h06C;
localparam [11:0] CRB_REG_RB_COEF0      = 12'h080;  // ten words

localparam [31:0] CRB_ID_VALUE          = 32'h43524231;

// CONTROL FIELDS
localparam CRB_CTRL_CAPTURE_EN   = 0;
localparam CRB_CTRL_AUTO_RETRY   = 1;
localparam CRB_CTRL_AUTO_RELEASE = 2;

// INTERRUPT BITS
localparam CRB_IRQ_SECTOR_DONE = 0;
localparam CRB_IRQ_SYNC_MISS   = 1;
localparam CRB_IRQ_SHORT       = 2;
localparam CRB_IRQ_LATE_START  = 3;
localparam CRB_IRQ_FAULT       = 4;
localparam CRB_IRQ_CMD_ERROR   = 5;
localparam CRB_IRQ_OVERFLOW    = 6;
localparam CRB_IRQ_REPLAY_DONE = 7;
localparam CRB_IRQ_LOCK_LOST   = 8;
localparam CRB_IRQ_W           = 9;

// BUFFER COMMANDS AND STATES
localparam [2:0] CRB_CMD_LOCK    = 3'd1;
localparam [2:0] CRB_CMD_REPLAY  = 3'd2;
localparam [2:0] CRB_CMD_RELEASE = 3'd3;
localparam [2:0] CRB_CMD_CANCEL  = 3'd4;
localparam [2:0] CRB_BUF_EMPTY     = 3'd0;
localparam [2:0] CRB_BUF_CAPTURING = 3'd1;
localparam [2:0] CRB_BUF_HELD      = 3'd2;
localparam [2:0] CRB_BUF_LOCKED    = 3'd3;
localparam [2:0] CRB_BUF_REPLAYING = 3'd4;
localparam [2:0] CRB_BUF_INVALID   = 3'd5;
localparam CRB_BUF_ERR_TAG       = 0;
localparam CRB_BUF_ERR_BUSY      = 1;
localparam CRB_BUF_ERR_OVERFLOW  = 2;
localparam CRB_BUF_ERR_CANCELLED = 3;
localparam CRB_BUF_ERR_W         = 4;

// SHADOWED DATAPATH SETTINGS
localparam [11:0] CRB_REG_SHADOW_BASE   = 12'h100;
localparam [11:0] CRB_REG_FE_GAIN       = 12'h100;
localparam [11:0] CRB_REG_FE_OFFSET     = 12'h104;
localparam [11:0] CRB_REG_FE_AGC        = 12'h108;
localparam [11:0] CRB_REG_FE_BLW        = 12'h10C;
localparam [11:0] CRB_REG_EQ_COEF0      = 12'h140;  // ten words
localparam [11:0] CRB_REG_EQ_TARGET     = 12'h168;
localparam [11:0] CRB_REG_EQ_LMS        = 12'h16C;
localparam [11:0] CRB_REG_EQ_ADAPT_MASK = 12'h170;
localparam [11:0] CRB_REG_TR_CTRL       = 12'h180;
localparam [11:0] CRB_REG_TR_PHASE      = 12'h184;
localparam [11:0] CRB_REG_TR_FREQ       = 12'h188;
localparam [11:0] CRB_REG_TR_GAIN_ACQ   = 12'h18C;
localparam [11:0] CRB_REG_TR_GAIN_TRK   = 12'h190;
localparam [11:0] CRB_REG_TR_SWITCH     = 12'h194;
localparam [11:0] CRB_REG_TR_ZPS_TARGET = 12'h198;
localparam [11:0] CRB_REG_VIT_MASK      = 12'h1C0;
localparam [11:0] CRB_REG_VIT_CTRL      = 12'h1C4;
localparam [11:0] CRB_REG_SYNC_PATTERN  = 12'h1D0;
localparam [11:0] CRB_REG_SYNC_CTRL     = 12'h1D4;
localparam [11:0] CRB_REG_SYNC_WIN_START = 12'h1D8;
localparam [11:0] CRB_REG_SYNC_WIN_LEN  = 12'h1DC;
localparam [11:0] CRB_REG_SECTOR_BYTES  = 12'h1E0;
localparam [11:0] CRB_REG_ERASE_GUARD   = 12'h1E4;
localparam [11:0] CRB_REG_FLT_SAT       = 12'h200;
localparam [11:0] CRB_REG_FLT_TA        = 12'h204;
localparam [11:0] CRB_REG_FLT_DROP      = 12'h208;
localparam [11:0] CRB_REG_FLT_LOL       = 12'h20C;
localparam [11:0] CRB_REG_FLT_MASK      = 12'h210;
localparam [11:0] CRB_REG_FLT_HOLDOFF   = 12'h214;
localparam [11:0] CRB_REG_FLT_AUTOLOCK  = 12'h218;
localparam [11:0] CRB_REG_FLT_TA_COMP   = 12'h21C;
localparam [11:0] CRB_REG_ALT_FE_GAIN   = 12'h280;
localparam [11:0] CRB_REG_ALT_FE_OFFSET = 12'h284;
localparam [11:0] CRB_REG_ALT_FE_AGC    = 12'h288;
localparam [11:0] CRB_REG_ALT_FE_BLW    = 12'h28C;
localparam [11:0] CRB_REG_ALT_FLT_TA    = 12'h290;
localparam [11:0] CRB_REG_ALT_FLT_TA_COMP = 12'h294;
localparam [11:0] CRB_REG_ALT_EQ_LMS    = 12'h298;
localparam [11:0] CRB_REG_ALT_EQ_ADAPT_MASK = 12'h29C;
localparam [11:0] CRB_REG_ALT_SYNC_TOL  = 12'h2A0;
localparam [11:0] CRB_REG_ALT_ERASE_GUARD = 12'h2A4;
localparam [11:0] CRB_REG_FDTS_PLANE0   = 12'h400;  // 0x20 per plane
localparam [11:0] CRB_REG_FDTS_PLANE_STRIDE = 12'h020;
localparam [11:0] CRB_REG_FDTS_MAP0     = 12'h600;  // 0x08 per term
localparam [11:0] CRB_REG_FDTS_MAP_STRIDE = 12'h008;

// RESET VALUES
localparam [9:0]  CRB_DEF_FE_GAIN       = 10'h100;
localparam [9:0]  CRB_DEF_FE_OFFSET     = 10'h000;
localparam [8:0]  CRB_DEF_FE_AGC        = 9'h008;
localparam [8:0]  CRB_DEF_FE_BLW        = 9'h008;
localparam [9:0]  CRB_DEF_EQ_MAIN       = 10'd102;
localparam        CRB_DEF_EQ_MAIN_TAP   = 3;
localparam [5:0]  CRB_DEF_EQ_LMS        = 6'h08;
localparam [9:0]  CRB_DEF_EQ_ADAPT_MASK = 10'h3FF;
localparam [1:0]  CRB_DEF_TR_CTRL       = 2'b00;
localparam [12:0] CRB_DEF_TR_GAIN_ACQ   = 13'h0A04;
localparam [12:0] CRB_DEF_TR_GAIN_TRK   = 13'h0C06;
localparam [10:0] CRB_DEF_TR_SWITCH     = 11'h100;
localparam [15:0] CRB_DEF_VIT_MASK      = 16'hFFFF;
localparam [2:0]  CRB_DEF_VIT_BM_SHIFT  = 3'd4;
localparam [31:0] CRB_DEF_SYNC_PATTERN  = 32'hDDE14975;
localparam [5:0]  CRB_DEF_SYNC_LEN      = 6'd32;
localparam [2:0]  CRB_DEF_SYNC_TOL      = 3'd2;
localparam [15:0] CRB_DEF_SYNC_WIN_START = 16'h0000;
localparam [15:0] CRB_DEF_SYNC_WIN_LEN  = 16'h0800;
localparam [12:0] CRB_DEF_SECTOR_BYTES  = 13'h1000;
localparam [3:0]  CRB_DEF_ERASE_GUARD   = 4'h2;
localparam [15:0] CRB_DEF_FLT_SAT       = 16'h1008;
localparam [31:0] CRB_DEF_FLT_TA        = 32'h00300040;
localparam [31:0] CRB_DEF_FLT_DROP      = 32'h00100008;
localparam [31:0] CRB_DEF_FLT_LOL       = 32'h00800400;
localparam [31:0] CRB_DEF_FLT_MASK      = 32'h1E1F1F1F;
localparam [7:0]  CRB_DEF_FLT_HOLDOFF   = 8'h08;
localparam [4:0]  CRB_DEF_FLT_AUTOLOCK  = 5'h1E;
localparam        CRB_DEF_FLT_TA_COMP   = 1'b1;
