// Framing constants shared by rft_frm and rft_frm_track, included inside
// module bodies after rft_defs.vh

// mark registers
localparam integer MARK_MAX = 32;
localparam integer LEN_W = 6;
localparam [LEN_W-1:0] LEN_MAX = 6'd32;
localparam integer TOL_W = 6;
localparam integer M_W = 4;
localparam integer WIN_W = 12;
localparam integer CFG_LEN_LSB = 0;
localparam integer CFG_TOL_LSB = 8;
localparam integer CFG_M_LSB = 16;
localparam integer CFG_WIN_LSB = 20;

// sector registers
localparam integer CNT_FIELD_W = 12;
localparam integer SECTOR_NUM_CW_LSB = 0;
localparam integer SECTOR_TRAIN_LSB = 16;
localparam integer MISS_W = 4;
localparam integer SECTOR2_N_LSB = 0;

// resync window half-width while unsynchronized, and its cap
localparam integer HALF_W = 5;
localparam [HALF_W-1:0] HALF_MAX = 5'd31;

localparam [CW_BIT_W-1:0] BIT_LAST = 6'd63;
localparam [CNT_FIELD_W-1:0] TAIL_LAST = 12'd1;

// The decision with FLAG_PRE is the fifth after the last preamble bit.
localparam integer PRE_END_POS = 5;

// track modes
localparam integer MODE_W = 3;
localparam [MODE_W-1:0] MODE_IDLE = 3'd0;
localparam [MODE_W-1:0] MODE_SEARCH = 3'd1;
localparam [MODE_W-1:0] MODE_TRAIN = 3'd2;
localparam [MODE_W-1:0] MODE_DATA = 3'd3;
localparam [MODE_W-1:0] MODE_MARK = 3'd4;
localparam [MODE_W-1:0] MODE_TAIL = 3'd5;

// fields of the per-track state word
localparam integer F_HIST = 0;
localparam integer F_MODE = F_HIST + MARK_MAX;
localparam integer F_FOUND = F_MODE + MODE_W;
localparam integer F_LOS = F_FOUND + 1;
localparam integer F_RESYNC_NEXT = F_LOS + 1;
localparam integer F_RESYNC_CUR = F_RESYNC_NEXT + 1;
localparam integer F_CLOSED = F_RESYNC_CUR + 1;
localparam integer F_PARITY = F_CLOSED + 1;
localparam integer F_CARRY = F_PARITY + 1;
localparam integer F_FRESH = F_CARRY + FLAG_W;
localparam integer F_ROW = F_FRESH + LEN_W;
localparam integer F_BITPOS = F_ROW + ROW_W;
localparam integer F_CNT = F_BITPOS + CW_BIT_W;
localparam integer F_GRP = F_CNT + CNT_FIELD_W;
localparam integer F_MISS = F_GRP + M_W;
localparam integer F_LFSR = F_MISS + MISS_W;
localparam integer F_PRE_WAIT = F_LFSR + TRAIN_LFSR_W;
localparam integer ST_W = F_PRE_WAIT + 1;
