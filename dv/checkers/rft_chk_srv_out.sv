// Servo output FIFO rules, bound to rft_srv_out
module rft_chk_srv_out (
    input logic        clk,
    input logic        rst_n,
    input logic        pos_rec_valid,
    input logic [ 1:0] pos_rec_head,
    input logic [63:0] pos_rec,
    input logic [63:0] m_servo_tdata,
    input logic        m_servo_tvalid,
    input logic        m_servo_tready,
    input logic        m_servo_tlast,
    input logic        out_drop,
    input logic [ 1:0] out_drop_head
);

  localparam int Heads = 4;
  localparam int PerHead = 2;

  // Reference queues: every record that the FIFO is owed, per head, in the
  // order made. A record is owed when its head holds fewer than two.
  logic [63:0] chk_queue         [Heads] [PerHead];
  int          chk_held          [Heads];
  logic [ 1:0] chk_last;
  logic        chk_choosing;
  logic        chk_take;
  logic        chk_accept;
  logic [ 1:0] chk_port_head;
  logic [ 1:0] chk_expected_head;
  logic        chk_expected_any;

  assign chk_take = m_servo_tvalid && m_servo_tready;
  assign chk_accept = pos_rec_valid && chk_held[pos_rec_head] < PerHead;
  assign chk_port_head = m_servo_tdata[1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < Heads; h++) begin
        chk_held[h] <= 0;
        chk_queue[h][0] <= '0;
        chk_queue[h][1] <= '0;
      end
      chk_last <= 2'd3;
      chk_choosing <= 1'b1;
    end else begin
      for (int h = 0; h < Heads; h++) begin
        automatic int held = chk_held[h];
        automatic logic [63:0] first = chk_queue[h][0];
        automatic logic [63:0] second = chk_queue[h][1];
        if (chk_take && chk_port_head == 2'(h) && held > 0) begin
          first = second;
          held  = held - 1;
        end
        if (chk_accept && pos_rec_head == 2'(h)) begin
          if (held == 0) first = pos_rec;
          else second = pos_rec;
          held = held + 1;
        end
        chk_held[h] <= held;
        chk_queue[h][0] <= first;
        chk_queue[h][1] <= second;
      end
      if (chk_take) chk_last <= chk_port_head;
      chk_choosing <= !m_servo_tvalid || chk_take;
    end
  end

  // round-robin: the first head with a record after the head of the last
  // transfer, head 3 after reset
  always_comb begin
    chk_expected_head = chk_last;
    chk_expected_any  = 1'b0;
    for (int step = Heads; step >= 1; step--) begin
      if (chk_held[2'(chk_last+step)] > 0) begin
        chk_expected_head = 2'(chk_last + step);
        chk_expected_any  = 1'b1;
      end
    end
  end

  // the record's head field names its head
  a_head_field :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_rec_valid |-> pos_rec[1:0] == pos_rec_head);

  // a record is dropped exactly when its own head holds two, and every drop is
  // flagged with its head
  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      pos_rec_valid && chk_held[pos_rec_head] == PerHead |-> out_drop &&
      out_drop_head == pos_rec_head);
  a_no_drop_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_drop |-> pos_rec_valid && out_drop_head == pos_rec_head &&
      chk_held[pos_rec_head] == PerHead);

  // ownership: no head holds more than its two entries
  for (genvar h = 0; h < Heads; h++) begin : g_head
    a_owned :
    assert property (@(posedge clk) disable iff (!rst_n) chk_held[h] <= PerHead);
  end

  // nothing lost, duplicated or reordered: the port shows a held record, the
  // oldest of its head, and it is shown while any record is held
  a_valid_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_servo_tvalid == (chk_held[0] + chk_held[1] + chk_held[2] + chk_held[3] > 0));
  a_port_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_servo_tvalid |-> chk_held[chk_port_head] > 0);
  a_port_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_servo_tvalid |-> m_servo_tdata == chk_queue[chk_port_head][0]);

  // the choice after an idle port or a completed transfer
  a_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_choosing && chk_expected_any |-> chk_port_head == chk_expected_head);

  // AXI4-Stream: held and unchanged until taken, TLAST on every record
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_servo_tvalid && !m_servo_tready |=> m_servo_tvalid && $stable(
      m_servo_tdata
  ));
  a_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_servo_tvalid |-> m_servo_tlast);
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_servo_tvalid, out_drop}
  ) && (!m_servo_tvalid || !$isunknown(
      m_servo_tdata
  )));

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) out_drop);
  c_all_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      chk_held[0] == 2 && chk_held[1] == 2 && chk_held[2] == 2 && chk_held[3] == 2);
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_servo_tvalid && !m_servo_tready);

endmodule
