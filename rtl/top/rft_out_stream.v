// Return FIFO and AXI4-Stream output register of the output scheduler. The
// scheduler holds one credit per FIFO entry, so a write always finds room.
module rft_out_stream #(
    parameter integer DEPTH = 5
) (
    clk,
    rst_n,
    out_wr_valid,
    out_wr_data,
    out_wr_user,
    out_wr_last,
    out_credit,
    m_axis_tdata,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tlast,
    m_axis_tuser
);

  // The shared include holds every constant of the block.
  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_W = AXIS_W + TUSER_W + 1;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer COUNT_W = $clog2(DEPTH + 1);
  localparam integer PTR_LAST_INT = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = PTR_LAST_INT[PTR_W-1:0];

  input wire clk;
  input wire rst_n;

  // beats from the read pipeline
  input wire out_wr_valid;
  input wire [AXIS_W-1:0] out_wr_data;
  input wire [TUSER_W-1:0] out_wr_user;
  input wire out_wr_last;

  // one credit back per entry that leaves the FIFO
  output wire out_credit;

  // stream
  output reg [AXIS_W-1:0] m_axis_tdata;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg m_axis_tlast;
  output reg [TUSER_W-1:0] m_axis_tuser;

  reg     [ENTRY_W-1:0] out_fifo                                                     [0:DEPTH-1];
  reg     [  PTR_W-1:0] out_wr_ptr;
  reg     [  PTR_W-1:0] out_rd_ptr;
  reg     [COUNT_W-1:0] out_fill;

  wire                  out_fifo_any = out_fill != {COUNT_W{1'b0}};
  wire                  out_load = out_fifo_any && (!m_axis_tvalid || m_axis_tready);
  reg     [ENTRY_W-1:0] out_head;
  integer               entry;

  always @(*) begin
    out_head = {ENTRY_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (out_rd_ptr == entry[PTR_W-1:0]) begin
        out_head = out_fifo[entry];
      end
    end
  end

  assign out_credit = out_load;

  // storage
  always @(posedge clk) begin
    if (out_wr_valid) begin
      out_fifo[out_wr_ptr] <= {out_wr_last, out_wr_user, out_wr_data};
    end
  end

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr <= {PTR_W{1'b0}};
      out_rd_ptr <= {PTR_W{1'b0}};
      out_fill   <= {COUNT_W{1'b0}};
    end else begin
      if (out_wr_valid) begin
        out_wr_ptr <= out_wr_ptr == PTR_LAST ? {PTR_W{1'b0}} : out_wr_ptr + 1'b1;
      end
      if (out_load) begin
        out_rd_ptr <= out_rd_ptr == PTR_LAST ? {PTR_W{1'b0}} : out_rd_ptr + 1'b1;
      end
      out_fill <= out_fill + {{(COUNT_W - 1) {1'b0}}, out_wr_valid} -
          {{(COUNT_W - 1) {1'b0}}, out_load};
    end
  end

  // output register, loaded only when empty or taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= {AXIS_W{1'b0}};
      m_axis_tuser  <= {TUSER_W{1'b0}};
      m_axis_tlast  <= 1'b0;
    end else if (out_load) begin
      m_axis_tvalid <= 1'b1;
      {m_axis_tlast, m_axis_tuser, m_axis_tdata} <= out_head;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

endmodule
