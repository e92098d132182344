// Servo output FIFO. Each head owns a queue of two entries that holds its
// records from acceptance until their transfer completes, the record on the
// port included, so a drop depends only on its own head. The port reads the
// front entry of one head, chosen round-robin whenever the port is idle or a
// transfer completes.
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
  output wire m_servo_tvalid;
  input wire m_servo_tready;
  output wire m_servo_tlast;
  output wire out_drop;
  output wire [SRV_HEAD_W-1:0] out_drop_head;

  reg     [    BODY_W-1:0] out_front     [0:SRV_HEADS-1];
  reg     [    BODY_W-1:0] out_back      [0:SRV_HEADS-1];
  reg     [ SRV_HEADS-1:0] out_held;
  reg     [ SRV_HEADS-1:0] out_full;
  reg     [SRV_HEAD_W-1:0] out_sel;

  wire                     out_take;
  wire                     out_full_in;
  reg     [ SRV_HEADS-1:0] out_push;
  reg     [ SRV_HEADS-1:0] out_pop;
  reg     [ SRV_HEADS-1:0] out_to_back;
  reg     [ SRV_HEADS-1:0] out_to_front;
  reg     [ SRV_HEADS-1:0] out_held_next;
  reg     [ SRV_HEADS-1:0] out_full_next;
  reg     [SRV_HEAD_W-1:0] out_sel_next;
  reg     [SRV_HEAD_W-1:0] out_cand;
  integer                  head;
  integer                  queue;
  integer                  step;

  // acceptance on the head's own occupancy
  assign out_take = m_servo_tvalid && m_servo_tready;
  assign out_full_in = out_full[pos_rec_head];
  assign out_drop = pos_rec_valid && out_full_in;
  assign out_drop_head = pos_rec_head;

  // Occupancy is kept as two flags per head, one for each entry in use. A
  // new record goes to the back entry when the front one stays, and to the
  // front when the queue is empty or its only record leaves in this cycle.
  always @(*) begin
    for (head = 0; head < SRV_HEADS; head = head + 1) begin
      out_push[head] = pos_rec_valid && !out_full_in && (pos_rec_head == head[SRV_HEAD_W-1:0]);
      out_pop[head] = out_take && (out_sel == head[SRV_HEAD_W-1:0]);
      out_to_back[head] = out_push[head] && out_held[head] && !out_pop[head];
      out_to_front[head] = out_push[head] && !out_to_back[head];
      out_held_next[head] = out_push[head] || (out_pop[head] ? out_full[head] : out_held[head]);
      out_full_next[head] = out_to_back[head] || (out_full[head] && !out_pop[head]);
    end
  end

  // Payload without reset: an entry is read only after a record was written
  // to it, and the port is not defined while TVALID is low.
  always @(posedge clk) begin
    for (queue = 0; queue < SRV_HEADS; queue = queue + 1) begin
      if (out_to_front[queue]) begin
        out_front[queue] <= pos_rec[SRV_REC_W-1:SRV_HEAD_W];
      end else if (out_pop[queue]) begin
        out_front[queue] <= out_back[queue];
      end
      if (out_to_back[queue]) out_back[queue] <= pos_rec[SRV_REC_W-1:SRV_HEAD_W];
    end
  end

  // round-robin: the first head with a record after the last one sent
  always @(*) begin
    out_sel_next = out_sel;
    for (step = SRV_HEADS; step >= 1; step = step - 1) begin
      out_cand = out_sel + step[SRV_HEAD_W-1:0];
      if (out_held_next[out_cand]) out_sel_next = out_cand;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_held <= {SRV_HEADS{1'b0}};
      out_full <= {SRV_HEADS{1'b0}};
      out_sel  <= SEL_RESET;
    end else begin
      out_held <= out_held_next;
      out_full <= out_full_next;
      if (!m_servo_tvalid || out_take) out_sel <= out_sel_next;
    end
  end

  // port
  assign m_servo_tvalid = |out_held;
  assign m_servo_tdata  = {out_front[out_sel], out_sel};
  assign m_servo_tlast  = m_servo_tvalid;

endmodule
