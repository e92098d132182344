// Shared widths, flag bits and event codes, included inside module bodies

// lane frame
localparam integer FRAME_LEN = 4;
localparam integer SLOT_W = 2;

// sample words
localparam integer ADC_W = 8;
localparam integer X_W = 10;
localparam integer Y_W = 8;
localparam integer REL_W = 4;

// flags carried with every word
localparam integer FLAG_W = 4;
localparam integer FLAG_ERASE = 0;
localparam integer FLAG_FREEZE = 1;
localparam integer FLAG_SLIP = 2;
localparam integer FLAG_PRE = 3;

// AFE control bus
localparam integer VGA_W = 8;
localparam integer OFS_W = 8;

// writer bus
localparam integer PRECOMP_W = 3;

// fine gain, unsigned with 8 fractional bits
localparam integer FGAIN_W = 10;

// tentative detector word: y and ideal value of step k - TDET_DELAY, leaving
// TDET_LATENCY cycles after the equalizer word of step k
localparam integer TDET_DELAY = 8;
localparam integer TDET_LATENCY = 4;
localparam integer TDET_S_W = 10;

// training burst: x^7 + x^6 + 1 from all ones, shared by writer and reader
localparam integer TRAIN_LFSR_W = 7;
localparam [TRAIN_LFSR_W-1:0] TRAIN_LFSR_SEED = 7'h7F;

// preamble tone, oldest bit first
localparam integer PRE_PERIOD = 4;
localparam [PRE_PERIOD-1:0] PRE_WORD = 4'b1100;

// timing
localparam integer PERIOD_W = 24;
localparam integer PERIOD_FRAC = 21;
localparam integer PHASE_W = 16;
localparam integer ADJ_W = 24;
localparam integer MM_W = 19;

// preamble qualifier error words
localparam integer GERR_W = 11;
localparam integer TERR_W = 12;

// equalizer coefficients
localparam integer COEF_W = 10;
localparam integer MAX_FIR_TAPS = 14;

// detector parameter store
localparam integer PRED_W = 8;
localparam integer TB_W = 10;
localparam integer ADD_W = 8;
localparam integer WMANT_W = 4;
localparam integer WSHIFT_W = 4;
localparam integer TGT_W = 8;
localparam integer NUM_CTX = 16;
localparam integer NUM_BRANCH = 32;

// per-track events, counted and raised as interrupt status
localparam integer EVT_W = 16;
localparam integer EVT_SAT = 0;
localparam integer EVT_TA = 1;
localparam integer EVT_DROPOUT = 2;
localparam integer EVT_FRAME_ERR = 3;
localparam integer EVT_SLIP = 4;
localparam integer EVT_SYNC_FOUND = 5;
localparam integer EVT_SYNC_MISS = 6;
localparam integer EVT_RESYNC_FOUND = 7;
localparam integer EVT_RESYNC_MISS = 8;
localparam integer EVT_LOSS_OF_SYNC = 9;
localparam integer EVT_PARITY_FAIL = 10;
localparam integer EVT_CORRECTED = 11;
localparam integer EVT_OVERFLOW = 12;
localparam integer EVT_LATE_DROP = 13;
localparam integer EVT_UNDERRUN = 14;
localparam integer EVT_SINGULAR = 15;
localparam integer CNT_W = 16;
localparam integer TRK_CNT_W = 8;

// sector and segment layout
localparam integer ROW_W = 12;
localparam integer CW_BITS = 64;
localparam integer CW_BIT_W = 6;
localparam integer SEG_BEATS = 5;
localparam integer BEAT_W = 3;
localparam integer RING_SEGS = 6;
localparam integer SEG_SLOT_W = 3;
localparam integer POS_W = ROW_W + CW_BIT_W;

// parity status of a segment
localparam integer PAR_W = 2;
localparam [PAR_W-1:0] PAR_OK = 2'd0;
localparam [PAR_W-1:0] PAR_FAIL = 2'd1;
localparam [PAR_W-1:0] PAR_CORRECTED = 2'd2;
localparam [PAR_W-1:0] PAR_NONE = 2'd3;

// output stream
localparam integer AXIS_W = 64;
localparam integer TUSER_W = 32;
localparam integer GTRK_W = 5;
localparam integer TU_TRACK_LSB = 0;
localparam integer TU_ROW_LSB = 5;
localparam integer TU_BEAT_LSB = 17;
localparam integer TU_ERASE_LSB = 20;
localparam integer TU_SYNC = 24;
localparam integer TU_RESYNC = 25;
localparam integer TU_PARITY_LSB = 26;
localparam integer TU_OVERFLOW = 28;
localparam integer TU_TIMEOUT = 29;
localparam integer TU_UNSYNC = 30;
localparam integer SKEW_LIMIT_W = 8;

// register port
localparam integer APB_ADDR_W = 18;
localparam integer APB_DATA_W = 32;
localparam integer REG_OFS_W = 12;

// post-processor: delay in decisions, word latency in cycles, metric widths
localparam integer PPP_DELAY = 68;
localparam integer PPP_LATENCY = 4;
localparam integer PPP_W_W = 11;
localparam integer PPP_V_W = 19;
localparam integer PPP_Q_W = 12;
localparam integer PPP_E_W = 17;
localparam integer PPP_M_W = 18;
localparam integer PPP_MASK_W = 8;
localparam integer PPP_THRESH_W = 8;
localparam integer PPP_EN_W = 16;

// detector trellis and back half; FLAG_PRE is not stored per step, it rides
// in a per-track pending-step register of the back half
localparam integer SOVA_STATES = 16;
localparam integer SOVA_STATE_W = 4;
localparam integer SOVA_DELTA_W = 4;
localparam integer SOVA_STEP_W = 7;
localparam integer SOVA_GROUP_LOG = 2;
localparam integer SOVA_FLAG_W = 3;
localparam integer SOVA_RELEASE_LAG = 104;
localparam integer SOVA_BM_W = 12;
localparam integer SOVA_DSHIFT_W = 4;
