// Register offsets and fields, included inside module bodies

// address split
localparam integer ADDR_BLOCK_LSB = 14;
localparam integer ADDR_BLOCK_W = 4;
localparam integer ADDR_TRACK_LSB = 12;
localparam integer BLOCK_GLOBAL = 8;

// per-track registers
localparam [11:0] R_TRK_CTRL = 12'h000;
localparam [11:0] R_TRK_BIT_PERIOD = 12'h004;
localparam [11:0] R_TRK_START_PHASE = 12'h008;
localparam [11:0] R_TRK_PHASE_STEP = 12'h00C;
localparam [11:0] R_TRK_STATUS = 12'h010;
localparam [11:0] R_TRK_IRQ_STATUS = 12'h014;
localparam [11:0] R_TRK_IRQ_ENABLE = 12'h018;
localparam [11:0] R_FE_DC = 12'h020;
localparam [11:0] R_FE_ASYM = 12'h024;
localparam [11:0] R_FE_TA = 12'h028;
localparam [11:0] R_FE_DROPOUT = 12'h02C;
localparam [11:0] R_AGC_CFG = 12'h030;
localparam [11:0] R_AGC_LOOP = 12'h034;
localparam [11:0] R_ITR_LOOP = 12'h038;
localparam [11:0] R_ITR_SLIP = 12'h03C;
localparam [11:0] R_EQ_CFG = 12'h040;
localparam [11:0] R_DET_CFG = 12'h044;
localparam [11:0] R_DET_TARGET = 12'h048;
localparam [11:0] R_STAT_CFG = 12'h04C;
localparam [11:0] R_SYNC_PATTERN = 12'h050;
localparam [11:0] R_SYNC_CFG = 12'h054;
localparam [11:0] R_RESYNC_PATTERN = 12'h058;
localparam [11:0] R_RESYNC_CFG = 12'h05C;
localparam [11:0] R_SECTOR_CFG = 12'h060;
localparam [11:0] R_SECTOR_CFG2 = 12'h064;
localparam [11:0] R_PRE_CFG = 12'h068;
localparam [11:0] R_WR_CFG = 12'h06C;
localparam [11:0] R_WR_PERIOD = 12'h070;
localparam [11:0] R_TRK_LOOP_FREQ = 12'h074;
localparam [11:0] R_TRK_LOOP_GAIN = 12'h078;
localparam [11:0] R_PRE_SEARCH = 12'h07C;
localparam [11:0] R_COUNT_BASE = 12'h080;
localparam [11:0] R_FIR_COEF_BASE = 12'h100;
localparam [11:0] R_DET_STAGE_P1 = 12'h200;
localparam [11:0] R_DET_STAGE_P2 = 12'h204;
localparam [11:0] R_DET_STAGE_ADD = 12'h208;
localparam [11:0] R_DET_STAGE_WEIGHT = 12'h20C;
localparam [11:0] R_DET_STAGE_TB0 = 12'h210;
localparam [11:0] R_DET_STAGE_TB1 = 12'h214;
localparam [11:0] R_DET_COMMIT = 12'h218;
localparam [11:0] R_DET_CTX_BASE = 12'h300;
localparam [11:0] R_DET_TB_BASE = 12'h400;

// TRK_CTRL fields
localparam integer F_CTRL_ENABLE = 0;
localparam integer F_CTRL_EUCLID = 1;
localparam integer F_CTRL_ADAPT_HOLD = 2;
localparam integer F_CTRL_DC_LOOP_EN = 3;
localparam integer F_CTRL_WRITE_EN = 4;
localparam integer F_CTRL_CTX_RESET = 8;
localparam integer F_CTRL_PHASE_LOAD = 9;
localparam integer F_CTRL_SECTOR_ARM = 10;

// EQ_CFG fields
localparam integer F_EQ_LMS_EN = 0;
localparam integer F_EQ_STEP_LSB = 4;
localparam integer EQ_STEP_W = 3;

// global registers
localparam [11:0] R_GLB_ID = 12'h000;
localparam [11:0] R_GLB_CONFIG = 12'h004;
localparam [11:0] R_GLB_OUT_CFG = 12'h008;
localparam [11:0] R_GLB_IRQ_SUMMARY = 12'h00C;
localparam [11:0] R_GLB_IRQ_STATUS = 12'h010;
localparam [11:0] R_GLB_IRQ_ENABLE = 12'h014;
localparam [11:0] R_GLB_OVERFLOW_COUNT = 12'h018;
localparam [11:0] R_GLB_PPP_CFG = 12'h020;
localparam [11:0] R_GLB_PPP_EVENT_BASE = 12'h040;

localparam [31:0] RDC_ID_VALUE = 32'h5244_4301;
localparam integer NUM_PPP_EVENTS = 8;

// Implemented bits and reset values of the loop, statistics, preamble and
// write registers. The register block stores (write data & MASK) and resets
// to RESET, so bits outside the mask cost no flops and read as zero.
localparam [31:0] MASK_AGC_LOOP = 32'hFFFF_FFF3;
localparam [31:0] RESET_AGC_LOOP = 32'h0000_0000;
localparam [31:0] MASK_ITR_LOOP = 32'h3FF3_FF01;
localparam [31:0] RESET_ITR_LOOP = 32'h0000_0000;
localparam [31:0] MASK_ITR_SLIP = 32'h0FFF_000F;
localparam [31:0] RESET_ITR_SLIP = 32'h0000_0000;
localparam [31:0] MASK_EQ_CFG = 32'h0000_0071;
localparam [31:0] RESET_EQ_CFG = 32'h0000_0000;
localparam [31:0] MASK_STAT_CFG = 32'h0003_FFF3;
localparam [31:0] RESET_STAT_CFG = 32'h0000_0000;
localparam [31:0] MASK_PRE_CFG = 32'hFFFF_FFF1;
localparam [31:0] RESET_PRE_CFG = 32'h0000_0000;
localparam [31:0] MASK_PRE_SEARCH = 32'h0000_0FFF;
localparam [31:0] RESET_PRE_SEARCH = 32'h0000_0000;
localparam [31:0] MASK_WR_CFG = 32'h3FFF_0FFF;
localparam [31:0] RESET_WR_CFG = 32'h2840_0000;
localparam [31:0] MASK_WR_PERIOD = 32'h00FF_FF00;
localparam [31:0] RESET_WR_PERIOD = 32'h0040_0000;

// WR_PERIOD keeps bits 23:8 of the TRK_BIT_PERIOD format
localparam integer WR_PERIOD_LSB = 8;

// WR_CFG fields
localparam integer F_WR_PRECOMP_LSB = 0;
localparam integer F_WR_PRE_LEN_LSB = 16;
localparam integer WR_PRE_LEN_W = 8;
localparam integer F_WR_POST_LEN_LSB = 24;
localparam integer WR_POST_LEN_W = 6;

// TRK_STATUS bits of the preamble qualifier
localparam integer F_STATUS_ACQUIRING = 7;
localparam integer F_STATUS_LOCKED = 8;
localparam integer F_STATUS_TONE_MISS = 9;

// One-hot register selects, decoded once per lane and shared by the tracks
localparam integer SEL_CTRL = 0;
localparam integer SEL_BIT_PERIOD = 1;
localparam integer SEL_START_PHASE = 2;
localparam integer SEL_PHASE_STEP = 3;
localparam integer SEL_STATUS = 4;
localparam integer SEL_IRQ_STATUS = 5;
localparam integer SEL_IRQ_ENABLE = 6;
localparam integer SEL_FE_DC = 7;
localparam integer SEL_FE_ASYM = 8;
localparam integer SEL_FE_TA = 9;
localparam integer SEL_FE_DROPOUT = 10;
localparam integer SEL_AGC_CFG = 11;
localparam integer SEL_AGC_LOOP = 12;
localparam integer SEL_ITR_LOOP = 13;
localparam integer SEL_ITR_SLIP = 14;
localparam integer SEL_EQ_CFG = 15;
localparam integer SEL_DET_CFG = 16;
localparam integer SEL_DET_TARGET = 17;
localparam integer SEL_STAT_CFG = 18;
localparam integer SEL_SYNC_PATTERN = 19;
localparam integer SEL_SYNC_CFG = 20;
localparam integer SEL_RESYNC_PATTERN = 21;
localparam integer SEL_RESYNC_CFG = 22;
localparam integer SEL_SECTOR_CFG = 23;
localparam integer SEL_SECTOR_CFG2 = 24;
localparam integer SEL_PRE_CFG = 25;
localparam integer SEL_WR_CFG = 26;
localparam integer SEL_WR_PERIOD = 27;
localparam integer SEL_LOOP_FREQ = 28;
localparam integer SEL_LOOP_GAIN = 29;
localparam integer SEL_COUNT = 30;
localparam integer SEL_PRE_SEARCH = 31;
localparam integer NUM_SEL = 32;

// post-processor registers
localparam [31:0] MASK_GLB_PPP_CFG = 32'h0001_0FFF;
localparam [31:0] RESET_GLB_PPP_CFG = 32'h0000_0000;
localparam [31:0] MASK_GLB_PPP_EVENT = 32'h0001_FFFF;
localparam [31:0] RESET_GLB_PPP_EVENT = 32'h0000_0000;
localparam integer F_PPP_THRESH_LSB = 0;
localparam integer F_PPP_REL_LSB = 8;
localparam integer F_PPP_ENABLE = 16;
localparam integer F_PPP_EVENT_MASK_LSB = 0;
localparam integer F_PPP_EVENT_SIGN_LSB = 8;
localparam integer F_PPP_EVENT_EN = 16;

// STAT_CFG fields
localparam integer F_STAT_CTX_EN = 0;
localparam integer F_STAT_TGT_EN = 1;
localparam integer F_STAT_K = 4;
localparam integer F_STAT_TGT_MU = 8;
localparam integer F_STAT_MIN_COUNT = 12;
// AGC_LOOP fields
localparam integer F_AGC_LOOP_EN = 0;
localparam integer F_AGC_SEARCH_EN = 1;
localparam integer F_AGC_OFS_HYST_LSB = 4;
localparam integer F_AGC_ERR_MIN_LSB = 6;
localparam integer AGC_ERR_MIN_W = 2;
localparam integer F_AGC_ACQ_SHIFT_LSB = 8;
localparam integer F_AGC_TRK_SHIFT_LSB = 12;
localparam integer F_AGC_VGA_LATENCY_LSB = 16;
localparam integer F_AGC_SEARCH_STEP_LSB = 20;
localparam integer F_AGC_SEARCH_DWELL_LSB = 24;
// timing loop, slip and preamble fields
localparam integer F_ITR_LOOP_EN = 0;
localparam integer F_ITR_KP_ACQ = 8;
localparam integer F_ITR_KI_ACQ = 13;
localparam integer F_ITR_KP_TRK = 20;
localparam integer F_ITR_KI_TRK = 25;
localparam integer ITR_GAIN_W = 5;
localparam integer F_ITR_SLIP_WIN = 0;
localparam integer ITR_SLIP_WIN_W = 4;
localparam integer F_ITR_SLIP_BOUND = 16;
localparam integer ITR_SLIP_BOUND_W = 12;
localparam integer F_PRE_QUAL_EN = 0;
localparam integer F_PRE_LEN = 4;
localparam integer PRE_LEN_W = 10;
localparam integer F_PRE_DET_BLOCKS = 14;
localparam integer PRE_DET_BLOCKS_W = 2;
localparam integer F_PRE_ACQ_LEN = 16;
localparam integer PRE_ACQ_LEN_W = 8;
localparam integer F_PRE_AMP = 24;
localparam integer PRE_AMP_W = 8;
localparam integer F_PRE_SEARCH_WIN = 0;
localparam integer PRE_SEARCH_WIN_W = 12;
