// Cranesbill-RDC widths, stream sideband and table sizes.

// LANES AND SAMPLES
localparam CRB_LANES          = 8;
localparam CRB_ADC_W          = 6;
localparam CRB_ADC_BUS_W      = CRB_LANES * CRB_ADC_W;
localparam CRB_FE_W           = 8;                       // front-end output
localparam CRB_FE_BUS_W       = CRB_LANES * CRB_FE_W;
localparam CRB_EQ_W           = 8;                       // equalized sample
localparam CRB_EQ_BUS_W       = CRB_LANES * CRB_EQ_W;
localparam CRB_ERR_W          = 9;                       // equalized minus ideal
localparam CRB_ERR_BUS_W      = CRB_LANES * CRB_ERR_W;
localparam CRB_ADC_MIN        = -32;
localparam CRB_ADC_MAX        = 31;

// STREAM SIDEBAND
localparam CRB_SB_VALID       = 0;
localparam CRB_SB_SOS         = 1;                       // first beat of a sector
localparam CRB_SB_EOS         = 2;                       // last beat of a sector
localparam CRB_SB_REPLAY      = 3;
localparam CRB_SB_FAULT       = 4;
localparam CRB_SB_TAG_LSB     = 5;
localparam CRB_TAG_W          = 8;
localparam CRB_SB_LATE        = CRB_SB_TAG_LSB + CRB_TAG_W; // sector started late
localparam CRB_SB_W           = CRB_SB_LATE + 1;

// FRONT END
localparam CRB_FE_GAIN_W      = 10;                      // unsigned, 8 fraction bits
localparam CRB_FE_OFFSET_W    = 10;                      // signed, quarter ADC codes
localparam CRB_FE_ENV_W       = 10;
localparam CRB_FE_BASE_W      = 10;
localparam CRB_SFE_LATENCY    = 2;

// EQUALIZER
localparam CRB_FIR_TAPS       = 10;
localparam CRB_FIR_COEF_W     = 10;                      // signed, 8 fraction bits
localparam CRB_FIR_FRAC       = 8;
localparam CRB_EQ_LATENCY     = 4;
localparam CRB_TARGET_TAPS    = 4;
localparam CRB_TARGET_W       = 8;

// TENTATIVE DETECTOR
localparam CRB_FDTS_PLANES    = 16;
localparam CRB_FDTS_TERMS     = 8;
localparam CRB_FDTS_CTX       = 8;
localparam CRB_FDTS_TRIT_W    = 6;                       // three 2-bit trits
localparam CRB_FDTS_BASE_W    = 20;                      // signed, quarter units
localparam CRB_FDTS_FB_W      = 20;                      // signed, quarter units
localparam CRB_FDTS_FB_TAPS   = 3;
localparam CRB_FDTS_CODE_W    = 2 * CRB_FDTS_PLANES;
localparam CRB_FDTS_CMP_W     = 18;                      // context offset after narrowing
localparam CRB_FDTS_LATENCY   = 6;

// MAIN DETECTOR
localparam CRB_VIT_STATES     = 8;
localparam CRB_VIT_ENGINES    = 8;
localparam CRB_VIT_BM_W       = 8;
localparam CRB_VIT_PM_W       = 12;
localparam CRB_VIT_MASK_W     = 16;
localparam CRB_VIT_WIN_WARM   = 32;
localparam CRB_VIT_WIN_DECIDE = 64;
localparam CRB_VIT_WIN_TAIL   = 32;
localparam CRB_VIT_SHIFT_W    = 3;
localparam CRB_GUARD_W        = 4;                       // erasure guard in beats
localparam CRB_VIT_LATENCY    = 68;

// SYNC AND FRAMING
localparam CRB_SYNC_PAT_W     = 32;
localparam CRB_SYNC_LEN_W     = 6;
localparam CRB_SYNC_TOL_W     = 3;
localparam CRB_SYNC_WIN_W     = 16;                      // symbols
localparam CRB_SECTOR_BYTES_W = 13;
localparam CRB_SECTOR_BYTES_MAX = 4864;

// TIMING RECOVERY
localparam CRB_PHASE_W        = 7;                       // 1/128 UI per step
localparam CRB_PHASE_FRAC     = 16;
localparam CRB_PHASE_ACC_W    = CRB_PHASE_W + CRB_PHASE_FRAC;
localparam CRB_FREQ_W         = 20;                      // signed, 2^-16 steps per clock
localparam CRB_PHASE_SLEW     = 16;
localparam CRB_TR_GAIN_W      = 5;                       // shift amounts

// SECTOR SEQUENCER
localparam CRB_MIN_GAP        = 8;

// REPLAY BUFFER
localparam CRB_RAM_WORDS      = 1024;
localparam CRB_RAM_ADDR_W     = 10;
localparam CRB_RAM_DATA_W     = 256;
localparam CRB_RAM_BEATS_PER_WORD = 5;
localparam CRB_RAM_MACROS     = 4;
localparam CRB_MACRO_WORDS    = 256;

// APB
localparam CRB_APB_ADDR_W     = 12;
localparam CRB_APB_DATA_W     = 32;
