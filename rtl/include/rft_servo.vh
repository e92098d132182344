// Servo demodulator widths, registers and record fields, included inside module bodies

// heads and samples
localparam integer SRV_HEADS = 4;
localparam integer SRV_HEAD_W = 2;
localparam integer SRV_ADC_W = 8;
localparam integer SRV_U_W = 9;
localparam integer SRV_DC_W = 16;
localparam integer SRV_Y_W = 12;
localparam integer SRV_D_W = 2;
localparam integer SRV_D_MAX = 3;
localparam integer SRV_AMP_W = 24;
localparam integer SRV_AMP_FRAC = 12;
localparam integer SRV_THR_W = 12;

// time base: sample count, pulse times (6 fraction bits), stripe times (7)
localparam integer SRV_COUNT_W = 16;
localparam integer SRV_PULSE_FRAC = 6;
localparam integer SRV_PULSE_W = SRV_COUNT_W + SRV_PULSE_FRAC;
localparam integer SRV_STRIPE_FRAC = 7;
localparam integer SRV_STRIPE_W = SRV_COUNT_W + SRV_STRIPE_FRAC;
localparam integer SRV_FRAC_Q_W = 6;

// pitch (7 fraction bits), interval history (3 fraction bits)
localparam integer SRV_PITCH_W = 21;
localparam integer SRV_PITCH_INIT_W = 13;
localparam integer SRV_HIST_W = 16;
localparam integer SRV_HIST_LEN = 8;

// frame accumulators and ratios
localparam integer SRV_ACC_W = 23;
localparam integer SRV_RATIO_W = 16;
localparam integer SRV_PES_W = 16;
localparam integer SRV_SPEED_W = 16;
localparam integer SRV_FCOUNT_W = 8;

// LPOS
localparam integer SRV_SYNC_W = 8;
localparam integer SRV_WORD_W = 28;
localparam integer SRV_LPOS_BITS = 36;

// head state
localparam [1:0] SRV_ST_OFF = 2'd0;
localparam [1:0] SRV_ST_SEARCH = 2'd1;
localparam [1:0] SRV_ST_LOCK = 2'd2;

// record
localparam integer SRV_REC_W = 64;
localparam integer SRV_REC_HEAD_LSB = 0;
localparam integer SRV_REC_FRAME_LSB = 2;
localparam integer SRV_REC_PES1_LSB = 10;
localparam integer SRV_REC_PES2_LSB = 26;
localparam integer SRV_REC_SPEED_LSB = 42;
localparam integer SRV_REC_PES1_VALID = 58;
localparam integer SRV_REC_PES2_VALID = 59;
localparam integer SRV_REC_LPOS_BIT = 60;
localparam integer SRV_REC_LPOS_ERASED = 61;
localparam integer SRV_REC_BAD = 62;
localparam integer SRV_REC_LOCK = 63;

// output FIFO: entries owned by each head
localparam integer SRV_FIFO_PER_HEAD = 2;

// register block
localparam integer BLOCK_SERVO = 9;
localparam [11:0] R_SRV_CTRL = 12'h000;
localparam [11:0] R_SRV_PITCH_INIT = 12'h004;
localparam [11:0] R_SRV_DETECT = 12'h008;
localparam [11:0] R_SRV_AMP_INIT = 12'h00C;
localparam [11:0] R_SRV_FRAME_CFG = 12'h010;
localparam [11:0] R_SRV_PES_K = 12'h014;
localparam [11:0] R_SRV_PES_R0 = 12'h018;
localparam [11:0] R_SRV_SYNC = 12'h01C;
localparam [11:0] R_SRV_STATUS = 12'h020;
localparam [11:0] R_SRV_PITCH = 12'h024;
localparam [11:0] R_SRV_LAST_LO = 12'h028;
localparam [11:0] R_SRV_LAST_HI = 12'h02C;
localparam [11:0] R_SRV_LPOS_WORD = 12'h030;
localparam [11:0] R_SRV_IRQ_STATUS = 12'h034;
localparam [11:0] R_SRV_IRQ_ENABLE = 12'h038;
localparam [11:0] R_SRV_COUNT_BASE = 12'h040;
localparam integer SRV_NUM_COUNTS = 6;
localparam integer SRV_CNT_W = 16;

// register fields and reset values
localparam integer F_SRV_ENABLE = 0;
localparam integer F_SRV_REVERSE = 1;
localparam integer F_SRV_THR_FRAC_LSB = 0;
localparam integer F_SRV_AMP_DECAY_LSB = 4;
localparam integer F_SRV_DC_SHIFT_LSB = 8;
localparam integer F_SRV_THR_MIN_LSB = 12;
localparam integer F_SRV_LOSS_COUNT_LSB = 0;
localparam integer F_SRV_LPOS_THR_LSB = 8;
localparam integer SRV_SHIFT_W = 4;
localparam integer SRV_LPOS_THR_W = 6;
localparam [SRV_PITCH_INIT_W-1:0] SRV_PITCH_INIT_RESET = 13'd104;
localparam [3:0] SRV_THR_FRAC_RESET = 4'd6;
localparam [3:0] SRV_AMP_DECAY_RESET = 4'd12;
localparam [3:0] SRV_DC_SHIFT_RESET = 4'd10;
localparam [SRV_THR_W-1:0] SRV_THR_MIN_RESET = 12'd48;
localparam [SRV_THR_W-1:0] SRV_AMP_INIT_RESET = 12'd512;
localparam [3:0] SRV_LOSS_COUNT_RESET = 4'd4;
localparam [SRV_LPOS_THR_W-1:0] SRV_LPOS_THR_RESET = 6'd12;
localparam [SRV_PES_W-1:0] SRV_PES_K_RESET = 16'hE245;
localparam [SRV_RATIO_W-1:0] SRV_PES_R0_RESET = 16'h8000;
localparam [SRV_SYNC_W-1:0] SRV_SYNC_RESET = 8'hE8;

// events: counter index, and status bit where there is one
localparam integer SRV_EVT_FRAME = 0;
localparam integer SRV_EVT_BAD = 1;
localparam integer SRV_EVT_LOSS = 2;
localparam integer SRV_EVT_WORD = 3;
localparam integer SRV_EVT_ERASED = 4;
localparam integer SRV_EVT_OVERFLOW = 5;
localparam integer SRV_IRQ_LOSS = 0;
localparam integer SRV_IRQ_WORD = 1;
localparam integer SRV_IRQ_OVERFLOW = 2;
localparam integer SRV_IRQ_BAD = 3;
localparam integer SRV_IRQ_W = 4;

// interrupt summary and build word
localparam integer SUMMARY_SERVO = 9;
localparam integer F_CONFIG_SERVO = 16;
