// LPOS word framer of the four servo heads. Each frame close of an enabled
// head in LOCK shifts the frame's LPOS bit and erasure into the head's 36-bit
// window, which rides in a four-entry ring in step with the frame unit's
// output word. A word is taken when the sync pattern sits at the old end
// (forward) or reversed at the new end (reverse) with at most one of its bits
// erased, once 36 bits have come in since LOCK was entered and since the last
// word.
module rft_srv_lpos (
    clk,
    rst_n,
    srv_enable,
    srv_reverse,
    srv_sync,
    frm_close,
    frm_close_head,
    frm_lock,
    frm_loss,
    frm_lpos_bit,
    frm_lpos_erased,
    lpos_word_event,
    lpos_word_head,
    lpos_word_erased,
    lpos_word
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NH = SRV_HEADS;
  localparam integer HW = SRV_HEAD_W;
  localparam integer SW = SRV_SYNC_W;
  localparam integer DATA_W = SRV_WORD_W;
  localparam integer BITS = SRV_LPOS_BITS;
  localparam integer WAIT_W = 6;
  localparam integer LPOS_REG_W = DATA_W + 2;

  // Ring word: the 35 newest bits and erasures (newest in bit 0) and the
  // shifts still owed. The frame's own bit completes the window of 36.
  localparam integer HIST = BITS - 1;
  localparam integer R_BITS = 0;
  localparam integer R_ERASED = R_BITS + HIST;
  localparam integer R_WAIT = R_ERASED + HIST;
  localparam integer RING_W = R_WAIT + WAIT_W;

  localparam [WAIT_W-1:0] WAIT_FULL = BITS[WAIT_W-1:0];
  localparam [WAIT_W-1:0] WAIT_ONE = 6'd1;
  localparam [RING_W-1:0] RING_RESET = {WAIT_FULL, {(2 * HIST) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [NH-1:0] srv_enable;
  input wire [NH-1:0] srv_reverse;
  input wire [NH*SW-1:0] srv_sync;
  input wire frm_close;
  input wire [HW-1:0] frm_close_head;
  input wire frm_lock;
  input wire frm_loss;
  input wire frm_lpos_bit;
  input wire frm_lpos_erased;
  output reg lpos_word_event;
  output reg [HW-1:0] lpos_word_head;
  output reg lpos_word_erased;
  output reg [NH*LPOS_REG_W-1:0] lpos_word;

  // Bit order reversal of the sync pattern
  function [SW-1:0] reverse_sync;
    input [SW-1:0] value;
    integer i;
    begin
      reverse_sync = {SW{1'b0}};
      for (i = 0; i < SW; i = i + 1) reverse_sync[i] = value[SW-1-i];
    end
  endfunction

  // Bit order reversal of the oldest data bits
  function [DATA_W-1:0] reverse_data;
    input [DATA_W-1:0] value;
    integer i;
    begin
      reverse_data = {DATA_W{1'b0}};
      for (i = 0; i < DATA_W; i = i + 1) reverse_data[i] = value[DATA_W-1-i];
    end
  endfunction

  // At most one bit set
  function at_most_one;
    input [SW-1:0] value;
    integer i;
    reg seen;
    reg twice;
    begin
      seen  = 1'b0;
      twice = 1'b0;
      for (i = 0; i < SW; i = i + 1) begin
        twice = twice || (seen && value[i]);
        seen  = seen || value[i];
      end
      at_most_one = !twice;
    end
  endfunction

  // configuration of the head of the word
  reg enable_s0;
  reg rev_s0;
  reg [SW-1:0] sync_s0;
  integer h;

  always @* begin
    enable_s0 = 1'b0;
    rev_s0 = 1'b0;
    sync_s0 = {SW{1'b0}};
    for (h = 0; h < NH; h = h + 1) begin
      if (frm_close_head == h[HW-1:0]) begin
        enable_s0 = srv_enable[h];
        rev_s0 = srv_reverse[h];
        sync_s0 = srv_sync[h*SW+:SW];
      end
    end
  end

  // ring of the four heads' windows
  reg [RING_W-1:0] ring_s0;
  reg [RING_W-1:0] ring_s1;
  reg [RING_W-1:0] ring_s2;
  reg [RING_W-1:0] ring_s3;
  reg [RING_W-1:0] ring_next_s0;

  wire shift_s0 = frm_close && enable_s0;
  wire [BITS-1:0] bits_s0 = {ring_s0[R_BITS+:HIST], frm_lpos_bit};
  wire [BITS-1:0] erased_s0 = {ring_s0[R_ERASED+:HIST], frm_lpos_erased};
  wire [WAIT_W-1:0] wait_s0 = ring_s0[R_WAIT+:WAIT_W];
  wire ready_s0 = wait_s0 <= WAIT_ONE;

  // Sync bits in the order of SRV_SYNC: the oldest 8 forward, the newest 8
  // read back to front in reverse. One of them may be erased.
  wire [SW-1:0] sync_bits_s0 = rev_s0 ? reverse_sync(bits_s0[SW-1:0]) : bits_s0[BITS-1-:SW];
  wire [SW-1:0] sync_erased_s0 = rev_s0 ? erased_s0[SW-1:0] : erased_s0[BITS-1-:SW];
  wire match_s0 = sync_bits_s0 == sync_s0 && at_most_one(sync_erased_s0);
  wire word_s0 = shift_s0 && ready_s0 && match_s0;
  wire [DATA_W-1:0] data_s0 = rev_s0 ? reverse_data(bits_s0[BITS-1:SW]) : bits_s0[DATA_W-1:0];
  wire data_erased_s0 = rev_s0 ? |erased_s0[BITS-1:SW] : |erased_s0[DATA_W-1:0];

  // The count restarts whenever the head is out of LOCK, so a word needs 36
  // bits from the entry into LOCK on, and it restarts after each word.
  always @* begin
    ring_next_s0 = ring_s0;
    if (shift_s0) begin
      ring_next_s0[R_BITS+:HIST]   = bits_s0[HIST-1:0];
      ring_next_s0[R_ERASED+:HIST] = erased_s0[HIST-1:0];
      ring_next_s0[R_WAIT+:WAIT_W] = ready_s0 ? {WAIT_W{1'b0}} : wait_s0 - WAIT_ONE;
    end
    if (word_s0 || (frm_loss && frm_close) || !frm_lock || !enable_s0) begin
      ring_next_s0[R_WAIT+:WAIT_W] = WAIT_FULL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_s0 <= RING_RESET;
      ring_s1 <= RING_RESET;
      ring_s2 <= RING_RESET;
      ring_s3 <= RING_RESET;
    end else begin
      ring_s1 <= ring_next_s0;
      ring_s2 <= ring_s1;
      ring_s3 <= ring_s2;
      ring_s0 <= ring_s3;
    end
  end

  // word registers, whose VALID clears when ENABLE rises
  reg [NH-1:0] enable_before;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_before <= {NH{1'b0}};
      lpos_word <= {(NH * LPOS_REG_W) {1'b0}};
      lpos_word_event <= 1'b0;
      lpos_word_head <= {HW{1'b0}};
      lpos_word_erased <= 1'b0;
    end else begin
      enable_before <= srv_enable;
      for (k = 0; k < NH; k = k + 1) begin
        if (srv_enable[k] && !enable_before[k]) lpos_word[k*LPOS_REG_W+DATA_W+1] <= 1'b0;
        if (word_s0 && frm_close_head == k[HW-1:0]) begin
          lpos_word[k*LPOS_REG_W+:LPOS_REG_W] <= {1'b1, data_erased_s0, data_s0};
        end
      end
      lpos_word_event  <= word_s0;
      lpos_word_head   <= frm_close_head;
      lpos_word_erased <= word_s0 && data_erased_s0;
    end
  end

endmodule
