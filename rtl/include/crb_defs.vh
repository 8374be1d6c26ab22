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
localparam CRB_FE_LOOP_W      = 9;                       // step shift and enable
localparam CRB_FE_LOOP_EN     = 8;
localparam CRB_FE_STEP_W      = 5;
localparam CRB_SFE_LATENCY    = 2;

// EQUALIZER
localparam CRB_FIR_TAPS       = 10;
localparam CRB_FIR_COEF_W     = 10;                      // signed, 8 fraction bits
localparam CRB_FIR_FRAC       = 8;
localparam CRB_EQ_LATENCY     = 4;
localparam CRB_TARGET_TAPS    = 4;
localparam CRB_TARGET_W       = 8;
localparam CRB_EQ_LMS_W       = 6;                       // step, enable, source
localparam CRB_EQ_LMS_STEP_W  = 4;
localparam CRB_EQ_LMS_EN      = 4;
localparam CRB_EQ_LMS_SOURCE  = 5;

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
localparam CRB_LOL_REACH      = CRB_VIT_LATENCY - 3;    // beats ahead of a declaration that it erases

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
localparam CRB_TR_GAIN_REG_W  = 13;                      // proportional [4:0], integral [12:8]
localparam CRB_TR_GAIN_INT_LSB = 8;
localparam CRB_TR_CTRL_W      = 2;
localparam CRB_TR_CTRL_LOOP_EN = 0;
localparam CRB_TR_CTRL_ZPS_EN = 1;
localparam CRB_TR_SWITCH_W    = 11;
localparam CRB_TR_LOCK_W      = 24;                      // TR_LOCK register fields
localparam CRB_INTERP_DELAY   = 4;                       // external interpolator and ADC
localparam CRB_TR_FREQ_LIMIT  = 33554;                   // 500 ppm, 2^-16 steps per clock
localparam CRB_TR_FREQ_LIMIT_RETIMED = 83886;            // 1,250 ppm
localparam CRB_TR_DRIFT_SHIFT = 4;                       // 16 beats between the estimate's pairs
localparam CRB_TR_ITP_LEAD    = 6;                       // tr_itp_phase ahead of its beat at the front-end output

// REPLAY TIMING MODES
localparam CRB_TR_MODE_W      = 2;
localparam [1:0] CRB_TR_MODE_HELD    = 2'd0;
localparam [1:0] CRB_TR_MODE_RETIMED = 2'd1;
localparam [1:0] CRB_TR_MODE_AUTO    = 2'd2;

// REPLAY INTERPOLATOR
localparam CRB_RPL_FRAC       = 2;                       // fraction bits of a replayed sample
localparam CRB_RPL_W          = CRB_ADC_W + CRB_RPL_FRAC; // quarter codes
localparam CRB_RPL_BUS_W      = CRB_LANES * CRB_RPL_W;
localparam CRB_ITP_TAPS       = 8;
localparam CRB_ITP_PHASES     = 32;                      // 1/32 UI
localparam CRB_ITP_PHASE_W    = 5;
localparam CRB_BEAT_IDX_W     = 13;                      // captured beat index
localparam CRB_LIVE_PHASE_W   = 16;                      // unwrapped live phase, 1/128 UI
localparam CRB_LIVE_PHASE_SLOT = 2;                       // word slot whose live phase is kept
localparam CRB_DEROT_SLEW     = 16;                      // de-rotation steps per output beat
localparam CRB_LIVE_PHASE_DELAY = CRB_INTERP_DELAY + 1;   // phase word to the beat it sampled on frc_sb
localparam CRB_SPANS          = 4;
localparam CRB_SPAN_LEAD_W    = 4;
localparam CRB_SPAN_KINDS_W   = 3;                       // saturation, asperity, dropout
localparam CRB_SPAN_COUNT_W   = 3;
localparam CRB_ALT_SPAN_W     = 12;                      // ALT_SPAN register fields
localparam CRB_ALT_SPAN_EN    = 0;
localparam CRB_ALT_SPAN_LEAD_LSB = 4;
localparam CRB_ALT_SPAN_FREEZE_LSB = 8;

// SECTOR SEQUENCER
localparam CRB_MIN_GAP        = 8;

// FAULTS AND FREEZE
localparam CRB_FREEZE_W       = 4;
localparam CRB_FREEZE_TIMING  = 0;
localparam CRB_FREEZE_LMS     = 1;
localparam CRB_FREEZE_GAIN    = 2;
localparam CRB_FREEZE_BASELINE = 3;
localparam CRB_FAULT_KINDS_W  = 4;
localparam CRB_FAULT_SAT      = 0;
localparam CRB_FAULT_TA       = 1;
localparam CRB_FAULT_DROP     = 2;
localparam CRB_FAULT_LOL      = 3;
localparam CRB_FLT_MASK_W     = 5;                       // four freezes and erase
localparam CRB_FLT_MASK_ERASE = 4;
localparam CRB_FLT_REG_W      = 32;
localparam CRB_FLT_SAT_W      = 16;
localparam CRB_FLT_HOLDOFF_W  = 8;
localparam CRB_FLT_MERGE_W    = 8;                       // span merge distance, beats
localparam CRB_FLT_AUTOLOCK_W = 5;
localparam CRB_TR_LOL_TAIL    = 16;                      // clocks tr_lol may follow a sector end

// REPLAY BUFFER
localparam CRB_RAM_WORDS      = 1024;
localparam CRB_RAM_ADDR_W     = 10;
localparam CRB_RAM_DATA_W     = 256;
localparam CRB_RAM_BEATS_PER_WORD = 5;
localparam CRB_RAM_MACROS     = 4;
localparam CRB_MACRO_WORDS    = 256;
localparam CRB_RAM_BEATS      = CRB_RAM_WORDS * CRB_RAM_BEATS_PER_WORD;
localparam CRB_CMD_OP_W       = 3;
localparam CRB_BUF_STATE_W    = 3;
localparam CRB_CAPT_TAIL_W    = 5;                       // capture tail, beats

// APB
localparam CRB_APB_ADDR_W     = 12;
localparam CRB_APB_DATA_W     = 32;
localparam CRB_APB_STRB_W     = CRB_APB_DATA_W / 8;
localparam CRB_APB_PROT_W     = 3;

// TIMING DETECTORS AND LOCK
localparam CRB_TR_VEC_W       = 12;                      // preamble DFT component
localparam CRB_TR_ANGLE_W     = 10;                      // 2^-10 UI, modulo 1 UI
localparam CRB_TR_MM_W        = 20;                      // Mueller-Muller beat sum
localparam CRB_TR_ERR_W       = 30;                      // loop error, 2^-16 steps
localparam CRB_TR_MAG_W       = 16;                      // error magnitude, 2^-12 UI
localparam CRB_TR_SUM_W       = CRB_EQ_W + 3;            // beat sum of error swings or ideal levels
localparam CRB_TR_LOCK_COUNT_LSB = 16;
localparam CRB_TR_LOCK_COUNT_W = 8;
localparam CRB_FLT_LOL_LIMIT_LSB = 16;
localparam CRB_FLT_LOL_LIMIT_W = 16;

// LOOP ACCUMULATORS
localparam CRB_FE_LOOP_FRAC   = 16;                      // gain and baseline fraction bits
localparam CRB_FE_AGC_SCALE   = 12;                      // gain-loop term shifted up before the step
localparam CRB_FE_BLW_W       = CRB_FE_OFFSET_W;         // baseline estimate, quarter codes
localparam CRB_EQ_LMS_FRAC    = 18;                      // coefficient fraction bits below the LSB
localparam CRB_EQ_LMS_SCALE   = 15;                      // LMS term shifted up before the step
localparam CRB_LMS_ERR_DELAY  = CRB_EQ_LATENCY + CRB_FDTS_LATENCY;
