// LPOS word rules, bound to rft_srv_lpos
module rft_chk_srv_lpos (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] srv_enable,
    input logic         frm_close,
    input logic [  1:0] frm_close_head,
    input logic         lpos_word_event,
    input logic [  1:0] lpos_word_head,
    input logic         lpos_word_erased,
    input logic [119:0] lpos_word
);

  localparam int NH = 4;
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

  a_word_at_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      lpos_word_event |-> chk_started && chk_close_before && lpos_word_head == chk_head_before)
  else $error("LPOS word of head %0d without a frame close of that head", lpos_word_head);

  a_erased_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) lpos_word_erased |-> lpos_word_event)
  else $error("erased flag without an LPOS word");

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
