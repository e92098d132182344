// Servo output FIFO. Each head owns a queue of two entries that holds its
// records from acceptance until their transfer completes, the record on the
// port included, so whether a record is dropped depends only on its own head.
// The port shows the oldest entry of the selected head, and whenever the port
// is idle or a transfer completes the next head is chosen round-robin after
// the head of the last transfer.
module rft_srv_out (
    clk,
    rst_n,
    pos_rec_valid,
    pos_rec_head,
    pos_rec,
    m_servo_tdata,
    m_servo_tvalid,
    m_servo_tready,
    m_servo_tlast,
    out_drop,
    out_drop_head
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_servo.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BODY_W = SRV_REC_W - SRV_HEAD_W;
  localparam integer ENTRIES = SRV_HEADS * SRV_FIFO_PER_HEAD;
  localparam integer COUNT_W = 2;
  localparam [COUNT_W-1:0] COUNT_FULL = 2'd2;
  localparam [SRV_HEAD_W-1:0] SEL_RESET = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire pos_rec_valid;
  input wire [SRV_HEAD_W-1:0] pos_rec_head;
  // The head field is stored as the queue index.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SRV_REC_W-1:0] pos_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [SRV_REC_W-1:0] m_servo_tdata;
  output reg m_servo_tvalid;
  input wire m_servo_tready;
  output wire m_servo_tlast;
  output wire out_drop;
  output wire [SRV_HEAD_W-1:0] out_drop_head;

  reg     [           BODY_W-1:0] out_entry      [0:ENTRIES-1];
  reg     [SRV_HEADS*COUNT_W-1:0] out_count;
  reg     [        SRV_HEADS-1:0] out_oldest;
  reg     [       SRV_HEAD_W-1:0] out_sel;

  wire                            out_take;
  wire                            out_full_in;
  reg     [        SRV_HEADS-1:0] out_push;
  reg     [        SRV_HEADS-1:0] out_pop;
  reg     [SRV_HEADS*COUNT_W-1:0] out_count_next;
  reg     [        SRV_HEADS-1:0] out_any_next;
  reg     [          ENTRIES-1:0] out_write;
  reg     [       SRV_HEAD_W-1:0] out_sel_next;
  reg     [       SRV_HEAD_W-1:0] out_cand;
  reg     [           BODY_W-1:0] out_head_body;
  integer                         head;
  integer                         step;
  integer                         entry;

  // acceptance on the head's own occupancy
  assign out_take = m_servo_tvalid && m_servo_tready;
  assign out_full_in = (out_count[pos_rec_head*COUNT_W+:COUNT_W] == COUNT_FULL);
  assign out_drop = pos_rec_valid && out_full_in;
  assign out_drop_head = pos_rec_head;

  always @(*) begin
    for (head = 0; head < SRV_HEADS; head = head + 1) begin
      out_push[head] = pos_rec_valid && !out_full_in && (pos_rec_head == head[SRV_HEAD_W-1:0]);
      out_pop[head] = out_take && (out_sel == head[SRV_HEAD_W-1:0]);
      out_count_next[head*COUNT_W+:COUNT_W] = out_count[head*COUNT_W+:COUNT_W] +
          {{(COUNT_W - 1) {1'b0}}, out_push[head]} - {{(COUNT_W - 1) {1'b0}}, out_pop[head]};
      out_any_next[head] = (out_count_next[head*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}});
    end
  end

  // A new record goes behind the head's oldest one, or into the oldest
  // entry when the queue is empty.
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      out_write[entry] = out_push[entry/SRV_FIFO_PER_HEAD] &&
          ((entry % SRV_FIFO_PER_HEAD) == {31'd0, out_oldest[entry/SRV_FIFO_PER_HEAD] ^
           (out_count[(entry/SRV_FIFO_PER_HEAD)*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}})});
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (out_write[entry]) out_entry[entry] <= pos_rec[SRV_REC_W-1:SRV_HEAD_W];
    end
  end

  // round-robin: the first head with a record after the last one sent
  always @(*) begin
    out_sel_next = out_sel;
    for (step = SRV_HEADS; step >= 1; step = step - 1) begin
      out_cand = out_sel + step[SRV_HEAD_W-1:0];
      if (out_any_next[out_cand]) out_sel_next = out_cand;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= {(SRV_HEADS * COUNT_W) {1'b0}};
      out_oldest <= {SRV_HEADS{1'b0}};
      out_sel <= SEL_RESET;
      m_servo_tvalid <= 1'b0;
    end else begin
      out_count  <= out_count_next;
      out_oldest <= out_oldest ^ out_pop;
      if (!m_servo_tvalid || out_take) out_sel <= out_sel_next;
      m_servo_tvalid <= |out_any_next;
    end
  end

  // port
  always @(*) begin
    out_head_body = out_entry[{out_sel, out_oldest[out_sel]}];
  end

  assign m_servo_tdata = {out_head_body, out_sel};
  assign m_servo_tlast = m_servo_tvalid;

endmodule
