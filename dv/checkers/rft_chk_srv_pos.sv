// Servo position and record rules, bound to rft_srv_pos
module rft_chk_srv_pos (
    input logic        clk,
    input logic        rst_n,
    input logic        frm_close,
    input logic [ 1:0] frm_close_head,
    input logic [ 3:0] srv_enable,
    input logic [ 1:0] pos_head_s4,
    input logic        pos_active_s4,
    input logic [ 1:0] pos_st_s4,
    input logic        pos_rvalid_s4,
    input logic        pos_start_s4,
    input logic        pos_push_s4,
    input logic        pos_ratio_start,
    input logic [22:0] pos_ratio_num,
    input logic [22:0] pos_ratio_den,
    input logic        pos_rec_valid,
    input logic [ 1:0] pos_rec_head,
    input logic [63:0] pos_rec
);

  localparam int HEADS = 4;
  localparam int SETTLE_CYCLES = 8;
  localparam logic [1:0] ST_IDLE = 2'd0;

  int chk_age;
  logic [HEADS-1:0] chk_restarted;
  logic [7:0] chk_frame_last[HEADS];

  wire chk_settled = chk_age >= SETTLE_CYCLES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_age <= 0;
      chk_restarted <= '1;
      for (int h = 0; h < HEADS; h++) chk_frame_last[h] <= '0;
    end else begin
      if (chk_age < SETTLE_CYCLES) chk_age <= chk_age + 1;
      for (int h = 0; h < HEADS; h++) begin
        if (pos_rec_valid && pos_rec_head == 2'(h)) begin
          chk_restarted[h]  <= 1'b0;
          chk_frame_last[h] <= pos_rec[9:2];
        end
        if (!pos_active_s4 && pos_head_s4 == 2'(h)) chk_restarted[h] <= 1'b1;
      end
    end
  end

  // slot rule: a close comes in its head's slot of the ring
  a_close_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_settled && frm_close && pos_active_s4) |-> frm_close_head == pos_head_s4)
  else $error("close of head %0d in the slot of head %0d", frm_close_head, pos_head_s4);

  // A close never finds the head's last frame waiting for a ratio. Together
  // with the four free visits of each ratio in the divider and the next
  // request or record in the visit after the result, both ratios of a frame
  // end within ten visits without a fraction.
  a_close_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frm_close && pos_active_s4) |-> pos_st_s4 == ST_IDLE)
  else $error("close of head %0d while its last frame waits", pos_head_s4);

  a_result_moves_on :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pos_active_s4 && pos_rvalid_s4 && pos_st_s4 != ST_IDLE) |-> (pos_start_s4 || pos_push_s4))
  else
    $error(
        "ratio result of head %0d neither starts the next ratio nor makes the record", pos_head_s4
    );

  a_ratio_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_ratio_start |-> pos_ratio_num < pos_ratio_den)
  else $error("ratio request %0d / %0d out of bounds", pos_ratio_num, pos_ratio_den);

  // The frame ring and the PES pipeline have no reset, so a record and a
  // request must be known whenever they are valid.
  a_record_known :
  assert property (@(posedge clk) disable iff (!rst_n) pos_rec_valid |-> !$isunknown(
      {pos_rec_head, pos_rec}
  ))
  else $error("record of head %0d carries an unknown value", pos_rec_head);

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) pos_ratio_start |-> !$isunknown(
      {pos_ratio_num, pos_ratio_den}
  ))
  else $error("ratio request carries an unknown operand");

  // records only for enabled heads, with consistent fields
  a_record_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pos_rec_valid |-> srv_enable[pos_rec_head])
  else $error("record of disabled head %0d", pos_rec_head);

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_rec_valid |-> (pos_rec[1:0] == pos_rec_head && (pos_rec[58] || pos_rec[25:10] == '0) &&
      (pos_rec[59] || pos_rec[41:26] == '0) &&
      (!pos_rec[62] || (pos_rec[57:42] == '0 && !pos_rec[58] && !pos_rec[59]))))
  else $error("record of head %0d has inconsistent fields: %h", pos_rec_head, pos_rec);

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_rec_valid |->
      pos_rec[9:2] == (chk_restarted[pos_rec_head] ? 8'd0 : chk_frame_last[pos_rec_head] + 8'd1))
  else $error("record of head %0d has frame count %0d", pos_rec_head, pos_rec[9:2]);

endmodule
