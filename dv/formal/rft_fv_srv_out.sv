// Proof harness of the servo output FIFO: free records, heads and TREADY
module rft_fv_srv_out (
    input logic        clk,
    input logic        reset_request,
    input logic        pos_rec_valid,
    input logic [ 1:0] pos_rec_head,
    input logic [63:0] pos_rec,
    input logic        m_servo_tready,
    input logic        watch
);

  localparam int Heads = 4;
  localparam logic [1:0] PerHead = 2'd2;

  logic        started = 1'b0;
  logic        rst_n;
  logic [63:0] m_servo_tdata;
  logic        m_servo_tvalid;
  logic        m_servo_tlast;
  logic        out_drop;
  logic [ 1:0] out_drop_head;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_srv_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .pos_rec_valid(pos_rec_valid),
      .pos_rec_head(pos_rec_head),
      .pos_rec(pos_rec),
      .m_servo_tdata(m_servo_tdata),
      .m_servo_tvalid(m_servo_tvalid),
      .m_servo_tready(m_servo_tready),
      .m_servo_tlast(m_servo_tlast),
      .out_drop(out_drop),
      .out_drop_head(out_drop_head)
  );

  // a record carries its head in its head field
  p_head_field :
  assume property (@(posedge clk) !pos_rec_valid || pos_rec[1:0] == pos_rec_head);

  // records held per head, the head of the last transfer, and one watched
  // record with the records of its head ahead of it
  logic [ 1:0] fv_held       [Heads];
  logic [ 1:0] fv_last;
  logic        fv_choosing;
  logic        fv_take;
  logic [ 1:0] fv_port_head;
  logic        fv_accept;
  logic        fv_watching;
  logic [ 1:0] fv_watch_head;
  logic [ 1:0] fv_ahead;
  logic [63:0] fv_entry;
  logic        fv_watch_take;

  assign fv_take = m_servo_tvalid && m_servo_tready;
  assign fv_port_head = m_servo_tdata[1:0];
  assign fv_accept = pos_rec_valid && fv_held[pos_rec_head] != PerHead;
  assign fv_watch_take = fv_watching && fv_take && fv_port_head == fv_watch_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < Heads; h++) fv_held[h] <= 2'd0;
      fv_last <= 2'd3;
      fv_choosing <= 1'b1;
      fv_watching <= 1'b0;
      fv_watch_head <= 2'd0;
      fv_ahead <= 2'd0;
      fv_entry <= '0;
    end else begin
      for (int h = 0; h < Heads; h++) begin
        fv_held[h] <= fv_held[h] + 2'(fv_accept && pos_rec_head == 2'(h)) -
            2'(fv_take && fv_port_head == 2'(h));
      end
      if (fv_take) fv_last <= fv_port_head;
      fv_choosing <= !m_servo_tvalid || fv_take;
      if (!fv_watching && fv_accept && watch) begin
        fv_watching <= 1'b1;
        fv_watch_head <= pos_rec_head;
        fv_ahead <= fv_held[pos_rec_head] - 2'(fv_take && fv_port_head == pos_rec_head);
        fv_entry <= pos_rec;
      end else if (fv_watch_take) begin
        if (fv_ahead == 2'd0) fv_watching <= 1'b0;
        else fv_ahead <= fv_ahead - 2'd1;
      end
    end
  end

  logic [1:0] fv_expected_head;
  logic       fv_expected_any;

  always_comb begin
    fv_expected_head = fv_last;
    fv_expected_any  = 1'b0;
    for (int step = Heads; step >= 1; step--) begin
      if (fv_held[2'(fv_last+step)] != 2'd0) begin
        fv_expected_head = 2'(fv_last + step);
        fv_expected_any  = 1'b1;
      end
    end
  end

  // each record accepted leaves once, in its head's order and unchanged
  a_delivered :
  assert property (@(posedge clk) !rst_n || !(fv_watch_take && fv_ahead == 2'd0) ||
                   m_servo_tdata == fv_entry);
  a_no_extra :
  assert property (@(posedge clk) !rst_n || !m_servo_tvalid || fv_held[fv_port_head] != 2'd0);
  a_valid_while_held :
  assert property (@(posedge clk) !rst_n || m_servo_tvalid == (fv_held[0] != 2'd0 ||
                   fv_held[1] != 2'd0 || fv_held[2] != 2'd0 || fv_held[3] != 2'd0));

  // a head owns two entries, and a record is dropped exactly when its head
  // holds two
  a_owned :
  assert property (@(posedge clk) !rst_n || (fv_held[0] <= PerHead && fv_held[1] <= PerHead &&
                   fv_held[2] <= PerHead && fv_held[3] <= PerHead));
  a_drop :
  assert property (@(posedge clk) !rst_n || out_drop == (pos_rec_valid &&
                   fv_held[pos_rec_head] == PerHead));
  a_drop_head :
  assert property (@(posedge clk) !rst_n || !out_drop || out_drop_head == pos_rec_head);

  // round-robin choice after an idle port or a completed transfer
  a_round_robin :
  assert property (@(posedge clk) !rst_n || !(fv_choosing && fv_expected_any) ||
                   fv_port_head == fv_expected_head);

  // AXI4-Stream hold rule and TLAST
  logic        fv_stall;
  logic [63:0] fv_stall_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_stall <= 1'b0;
      fv_stall_data <= '0;
    end else begin
      fv_stall <= m_servo_tvalid && !m_servo_tready;
      fv_stall_data <= m_servo_tdata;
    end
  end

  a_valid_held :
  assert property (@(posedge clk) !rst_n || !fv_stall || (m_servo_tvalid &&
                   m_servo_tdata == fv_stall_data));
  a_last :
  assert property (@(posedge clk) !rst_n || !m_servo_tvalid || m_servo_tlast);

  // Induction helpers: the FIFO's occupancy flags follow the harness, the
  // selected head holds a record while the port is busy, and the watched
  // record sits in its head's front entry, or in the back entry behind one
  // record of its head.
  logic [ 3:0] fv_front_used;
  logic [ 3:0] fv_back_used;
  logic [ 1:0] fv_sel;
  logic [61:0] fv_stored;

  assign fv_front_used = u_out.out_held;
  assign fv_back_used = u_out.out_full;
  assign fv_sel = u_out.out_sel;
  assign fv_stored = fv_ahead[0] ? u_out.out_back[fv_watch_head] : u_out.out_front[fv_watch_head];

  a_counts :
  assert property (@(posedge clk) !rst_n || (
                   fv_front_used[0] == (fv_held[0] != 2'd0) && fv_back_used[0] == (fv_held[0] == PerHead) &&
                   fv_front_used[1] == (fv_held[1] != 2'd0) && fv_back_used[1] == (fv_held[1] == PerHead) &&
                   fv_front_used[2] == (fv_held[2] != 2'd0) && fv_back_used[2] == (fv_held[2] == PerHead) &&
                   fv_front_used[3] == (fv_held[3] != 2'd0) && fv_back_used[3] == (fv_held[3] == PerHead)));
  a_sel :
  assert property (@(posedge clk) !rst_n || (m_servo_tvalid ? fv_sel == fv_port_head :
                   fv_sel == fv_last));
  a_watched :
  assert property (@(posedge clk) !rst_n || !fv_watching || (fv_ahead < fv_held[fv_watch_head] &&
                   fv_stored == fv_entry[63:2] && fv_entry[1:0] == fv_watch_head));

  // reachability: the watched record leaves behind one of its own head after
  // a stall, with another head's record waiting
  c_delivered :
  cover property (@(posedge clk) rst_n && fv_watch_take && fv_ahead == 2'd0 && fv_stall &&
                  fv_held[fv_watch_head] == 2'd1 && fv_held[2'(fv_watch_head+1)] != 2'd0);
  c_drop :
  cover property (@(posedge clk) rst_n && out_drop && fv_watching);

endmodule
