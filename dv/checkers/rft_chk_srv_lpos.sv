// LPOS word rules, bound to rft_srv_lpos
module rft_chk_srv_lpos (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] srv_enable,
    input logic [  3:0] srv_reverse,
    input logic [ 31:0] srv_sync,
    input logic         frm_close,
    input logic [  1:0] frm_close_head,
    input logic         frm_lock,
    input logic         frm_loss,
    input logic         frm_lpos_bit,
    input logic         frm_lpos_erased,
    input logic         lpos_word_event,
    input logic [  1:0] lpos_word_head,
    input logic         lpos_word_erased,
    input logic [119:0] lpos_word
);

  localparam int NH = 4;
  localparam int SYNC_W = 8;
  localparam int DATA_W = 28;
  localparam int WINDOW = 36;
  localparam int WORD_REG_W = 30;
  localparam int VALID_BIT = 29;
  localparam int ERASED_BIT = 28;

  logic chk_started;
  logic chk_close_before;
  logic [1:0] chk_head_before;
  logic [NH-1:0] chk_enable_before;
  logic [NH*WORD_REG_W-1:0] chk_word_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_started <= 1'b0;
      chk_close_before <= 1'b0;
      chk_head_before <= '0;
      chk_enable_before <= '0;
      chk_word_before <= '0;
    end else begin
      chk_started <= 1'b1;
      chk_close_before <= frm_close && srv_enable[frm_close_head];
      chk_head_before <= frm_close_head;
      chk_enable_before <= srv_enable;
      chk_word_before <= lpos_word;
    end
  end

  // window of each head, and the bits shifted in since its last word or its
  // last visit out of LOCK (saturating at 36)
  logic [WINDOW-1:0] chk_bits[NH];
  logic [WINDOW-1:0] chk_erased[NH];
  int chk_count[NH];
  logic [WINDOW-1:0] chk_bits_now;
  logic [WINDOW-1:0] chk_erased_now;
  logic [SYNC_W-1:0] chk_sync_now;
  logic [SYNC_W-1:0] chk_sync_bits_now;
  logic [SYNC_W-1:0] chk_sync_erased_now;
  logic [DATA_W-1:0] chk_data_now;
  logic chk_data_erased_now;
  logic chk_shift_now;
  logic chk_found_now;
  logic chk_expect_word;
  logic chk_expect_erased;
  logic [DATA_W-1:0] chk_expect_data;

  always_comb begin
    chk_shift_now  = frm_close && srv_enable[frm_close_head];
    chk_bits_now   = {chk_bits[frm_close_head][WINDOW-2:0], frm_lpos_bit};
    chk_erased_now = {chk_erased[frm_close_head][WINDOW-2:0], frm_lpos_erased};
    chk_sync_now   = srv_sync[frm_close_head*SYNC_W+:SYNC_W];
    if (srv_reverse[frm_close_head]) begin
      for (int i = 0; i < SYNC_W; i++) chk_sync_bits_now[i] = chk_bits_now[SYNC_W-1-i];
      chk_sync_erased_now = chk_erased_now[SYNC_W-1:0];
      for (int i = 0; i < DATA_W; i++) chk_data_now[i] = chk_bits_now[WINDOW-1-i];
      chk_data_erased_now = |chk_erased_now[WINDOW-1:SYNC_W];
    end else begin
      chk_sync_bits_now = chk_bits_now[WINDOW-1-:SYNC_W];
      chk_sync_erased_now = chk_erased_now[WINDOW-1-:SYNC_W];
      chk_data_now = chk_bits_now[DATA_W-1:0];
      chk_data_erased_now = |chk_erased_now[DATA_W-1:0];
    end
    chk_found_now = chk_shift_now && chk_count[frm_close_head] >= WINDOW - 1 &&
        chk_sync_bits_now == chk_sync_now && $countones(chk_sync_erased_now) <= 1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < NH; h++) begin
        chk_bits[h]   <= '0;
        chk_erased[h] <= '0;
        chk_count[h]  <= 0;
      end
      chk_expect_word   <= 1'b0;
      chk_expect_erased <= 1'b0;
      chk_expect_data   <= '0;
    end else begin
      if (chk_shift_now) begin
        chk_bits[frm_close_head]   <= chk_bits_now;
        chk_erased[frm_close_head] <= chk_erased_now;
      end
      if (chk_found_now || !frm_lock || !srv_enable[frm_close_head] || (frm_loss && frm_close)) begin
        chk_count[frm_close_head] <= 0;
      end else if (chk_shift_now && chk_count[frm_close_head] < WINDOW) begin
        chk_count[frm_close_head] <= chk_count[frm_close_head] + 1;
      end
      chk_expect_word   <= chk_found_now;
      chk_expect_erased <= chk_data_erased_now;
      chk_expect_data   <= chk_data_now;
    end
  end

  a_word_at_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      lpos_word_event |-> chk_started && chk_close_before && lpos_word_head == chk_head_before)
  else $error("LPOS word of head %0d without a frame close of that head", lpos_word_head);

  a_erased_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) lpos_word_erased |-> lpos_word_event)
  else $error("erased flag without an LPOS word");

  a_word_when_found :
  assert property (@(posedge clk) disable iff (!rst_n) chk_started |->
      lpos_word_event == chk_expect_word)
  else
    $error(
        "head %0d: LPOS word %0b, the window and the 36-bit count give %0b",
        $sampled(
            chk_head_before
        ),
        $sampled(
            lpos_word_event
        ),
        $sampled(
            chk_expect_word
        )
    );

  a_word_content :
  assert property (@(posedge clk) disable iff (!rst_n) lpos_word_event |->
      lpos_word_erased == chk_expect_erased &&
      lpos_word[lpos_word_head*WORD_REG_W+:DATA_W] == chk_expect_data)
  else
    $error(
        "head %0d: LPOS word data or erased flag differ from the window", $sampled(lpos_word_head)
    );

  for (genvar h = 0; h < NH; h++) begin : g_head
    a_word_register :
    assert property (@(posedge clk) disable iff (!rst_n)
        lpos_word_event && lpos_word_head == 2'(h) |->
        lpos_word[h*WORD_REG_W+VALID_BIT] && lpos_word[h*WORD_REG_W+ERASED_BIT] == lpos_word_erased)
    else $error("head %0d word register does not hold the new word", h);

    a_word_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_started && !(lpos_word_event && lpos_word_head == 2'(h)) |->
        lpos_word[h*WORD_REG_W+:VALID_BIT] == chk_word_before[h*WORD_REG_W+:VALID_BIT] &&
        (lpos_word[h*WORD_REG_W+VALID_BIT] == chk_word_before[h*WORD_REG_W+VALID_BIT] ||
         !lpos_word[h*WORD_REG_W+VALID_BIT] && $past(
        srv_enable[h] && !chk_enable_before[h]
    )))
    else $error("head %0d word register changed without a word", h);
  end

endmodule
