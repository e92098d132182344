// Proof harness of the scheduler's return FIFO and stream register: free beats and TREADY
module rft_fv_out_stream (
    input logic        clk,
    input logic        reset_request,
    input logic        out_wr_valid,
    input logic [63:0] out_wr_data,
    input logic [31:0] out_wr_user,
    input logic        out_wr_last,
    input logic        m_axis_tready,
    input logic        watch
);

  localparam int DEPTH = 9;
  localparam int ENTRY_W = 64 + 32 + 1;

  logic        started = 1'b0;
  logic        rst_n;
  logic        out_credit;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tlast;
  logic [31:0] m_axis_tuser;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_out_stream #(
      .DEPTH(DEPTH)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .out_wr_valid(out_wr_valid),
      .out_wr_data(out_wr_data),
      .out_wr_user(out_wr_user),
      .out_wr_last(out_wr_last),
      .out_credit(out_credit),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

  // The scheduler writes only into an entry that it holds a credit for.
  logic [3:0] fv_entries;
  logic [4:0] fv_queued;
  logic       fv_transfer;

  assign fv_transfer = m_axis_tvalid && m_axis_tready;

  p_credit :
  assume property (@(posedge clk) !out_wr_valid || fv_entries < 4'(DEPTH) || out_credit);

  // beats written and not yet sent, and one watched beat among them
  logic               fv_watching;
  logic [        4:0] fv_ahead;
  logic [ENTRY_W-1:0] fv_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_entries <= '0;
      fv_queued <= '0;
      fv_watching <= 1'b0;
      fv_ahead <= '0;
      fv_entry <= '0;
    end else begin
      fv_entries <= fv_entries + {3'b000, out_wr_valid} - {3'b000, out_credit};
      fv_queued  <= fv_queued + {4'b0000, out_wr_valid} - {4'b0000, fv_transfer};
      if (!fv_watching && out_wr_valid && watch) begin
        fv_watching <= 1'b1;
        fv_ahead <= fv_queued - {4'b0000, fv_transfer};
        fv_entry <= {out_wr_last, out_wr_user, out_wr_data};
      end else if (fv_watching && fv_transfer) begin
        if (fv_ahead == 5'd0) fv_watching <= 1'b0;
        else fv_ahead <= fv_ahead - 5'd1;
      end
    end
  end

  // each beat written leaves once, in order, unchanged, and nothing else leaves
  a_delivered :
  assert property (@(posedge clk) !rst_n || !(fv_watching && fv_ahead == 5'd0 && fv_transfer) ||
                   {m_axis_tlast, m_axis_tuser, m_axis_tdata} == fv_entry);
  a_no_extra :
  assert property (@(posedge clk) !rst_n || !fv_transfer || fv_queued != 5'd0);
  a_credit_per_entry :
  assert property (@(posedge clk) !rst_n || (fv_entries <= 4'(DEPTH) && (!out_credit || fv_entries != 4'd0)));

  // AXI4-Stream hold rule
  logic        fv_stall;
  logic [63:0] fv_stall_data;
  logic [31:0] fv_stall_user;
  logic        fv_stall_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_stall <= 1'b0;
      fv_stall_data <= '0;
      fv_stall_user <= '0;
      fv_stall_last <= 1'b0;
    end else begin
      fv_stall <= m_axis_tvalid && !m_axis_tready;
      fv_stall_data <= m_axis_tdata;
      fv_stall_user <= m_axis_tuser;
      fv_stall_last <= m_axis_tlast;
    end
  end

  a_valid_held :
  assert property (@(posedge clk) !rst_n || !fv_stall || (m_axis_tvalid &&
                   m_axis_tdata == fv_stall_data && m_axis_tuser == fv_stall_user &&
                   m_axis_tlast == fv_stall_last));

  // Induction helpers: the FIFO's pointers and fill follow the counts, and
  // the watched beat sits in the output register or at its FIFO entry.
  logic [3:0] fv_rd_ptr;
  logic [3:0] fv_wr_ptr;
  logic [3:0] fv_fill;
  logic [4:0] fv_index_wide;
  logic [3:0] fv_index;
  logic [ENTRY_W-1:0] fv_stored;

  assign fv_rd_ptr = u_stream.out_rd_ptr;
  assign fv_wr_ptr = u_stream.out_wr_ptr;
  assign fv_fill = u_stream.out_fill;
  assign fv_index_wide = 5'(fv_rd_ptr) + fv_ahead - {4'b0000, m_axis_tvalid};
  assign fv_index = fv_index_wide >= 5'(DEPTH) ? 4'(fv_index_wide - 5'(DEPTH)) : 4'(fv_index_wide);
  assign fv_stored = u_stream.out_fifo[fv_index];

  a_pointers :
  assert property (@(posedge clk) !rst_n || (fv_rd_ptr < 4'(DEPTH) && fv_wr_ptr < 4'(DEPTH) &&
                   fv_fill == fv_entries && 5'(fv_wr_ptr) == (5'(fv_rd_ptr) + 5'(fv_fill) >= 5'(DEPTH) ?
                   5'(fv_rd_ptr) + 5'(fv_fill) - 5'(DEPTH) : 5'(fv_rd_ptr) + 5'(fv_fill))));
  a_queued :
  assert property (@(posedge clk) !rst_n || fv_queued == 5'(fv_fill) + {4'b0000, m_axis_tvalid});
  a_watched :
  assert property (@(posedge clk) !rst_n || !fv_watching || (fv_ahead < fv_queued &&
                   ((m_axis_tvalid && fv_ahead == 5'd0) ?
                    {m_axis_tlast, m_axis_tuser, m_axis_tdata} == fv_entry : fv_stored == fv_entry)));


  // reachability: the watched beat leaves after a stall, behind another beat
  c_delivered :
  cover property (@(posedge clk) rst_n && fv_watching && fv_ahead == 5'd0 && fv_transfer &&
                  fv_stall && fv_queued > 5'd1);

endmodule
