// Event counters of the lane's tracks. The counters of each track ride in a
// ring of four registers that advances every cycle, so one set of
// saturating incrementers at the head serves every track in its slot. Events
// wait in a pending bit per track and code until their track reaches the
// head, which is at most four cycles, and so do a clear and a read.
module rft_lregs_count #(
    parameter integer TRACKS_PER_LANE = 4
) (
    clk,
    rst_n,
    cnt_event,
    cnt_clear,
    cnt_clear_track,
    cnt_clear_code,
    cnt_rd_req,
    cnt_rd_track,
    cnt_rd_code,
    cnt_rd_ack,
    cnt_rdata
);

  /* verilator lint_off UNUSEDPARAM */
  `include "rft_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TPL = TRACKS_PER_LANE;
  localparam integer CODE_W = 4;
  localparam integer RING_W = EVT_W * TRK_CNT_W;
  localparam integer HEAD = FRAME_LEN - 1;
  localparam [TRK_CNT_W-1:0] CNT_MAX = {TRK_CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire [TPL*EVT_W-1:0] cnt_event;
  input wire cnt_clear;
  input wire [SLOT_W-1:0] cnt_clear_track;
  input wire [CODE_W-1:0] cnt_clear_code;
  input wire cnt_rd_req;
  input wire [SLOT_W-1:0] cnt_rd_track;
  input wire [CODE_W-1:0] cnt_rd_code;
  output reg cnt_rd_ack;
  output reg [TRK_CNT_W-1:0] cnt_rdata;

  reg     [         RING_W-1:0] cnt_ring_q      [0:FRAME_LEN-1];
  reg     [          EVT_W-1:0] cnt_pend_q      [0:FRAME_LEN-1];
  reg     [         SLOT_W-1:0] cnt_slot_q;
  reg                           cnt_clr_valid_q;
  reg     [         SLOT_W-1:0] cnt_clr_track_q;
  reg     [         CODE_W-1:0] cnt_clr_code_q;

  reg     [FRAME_LEN*EVT_W-1:0] cnt_event_all;
  reg     [          EVT_W-1:0] cnt_head_event;
  reg     [          EVT_W-1:0] cnt_head_clear;
  reg     [         RING_W-1:0] cnt_head_next;
  reg                           cnt_rd_valid_q;
  reg     [         SLOT_W-1:0] cnt_rd_track_q;
  reg     [         CODE_W-1:0] cnt_rd_code_q;
  wire                          cnt_read_now;
  wire    [         CODE_W-1:0] cnt_read_code;
  wire                          cnt_clear_now;
  wire                          cnt_clear_held;
  integer                       idx;
  integer                       code;

  // events of all four slots
  always @(*) begin
    cnt_event_all = {(FRAME_LEN * EVT_W) {1'b0}};
    cnt_event_all[TPL*EVT_W-1:0] = cnt_event;
  end

  // A clear acts at once when its track is at the head, or else waits there.
  assign cnt_clear_now  = cnt_clear && (cnt_clear_track == cnt_slot_q);
  assign cnt_clear_held = cnt_clr_valid_q && (cnt_clr_track_q == cnt_slot_q);

  // head update
  always @(*) begin
    cnt_head_event = cnt_pend_q[cnt_slot_q] | cnt_event_all[cnt_slot_q*EVT_W+:EVT_W];
    cnt_head_clear = {EVT_W{1'b0}};
    for (code = 0; code < EVT_W; code = code + 1) begin
      cnt_head_clear[code] = (cnt_clear_now && (cnt_clear_code == code[CODE_W-1:0])) ||
          (cnt_clear_held && (cnt_clr_code_q == code[CODE_W-1:0]));
    end
    cnt_head_next = cnt_ring_q[HEAD];
    for (code = 0; code < EVT_W; code = code + 1) begin
      if (cnt_head_clear[code]) begin
        cnt_head_next[code*TRK_CNT_W+:TRK_CNT_W] = {{(TRK_CNT_W - 1) {1'b0}}, cnt_head_event[code]};
      end else if (cnt_head_event[code] &&
                   (cnt_ring_q[HEAD][code*TRK_CNT_W+:TRK_CNT_W] != CNT_MAX)) begin
        cnt_head_next[code*TRK_CNT_W+:TRK_CNT_W] =
            cnt_ring_q[HEAD][code*TRK_CNT_W+:TRK_CNT_W] + 1'b1;
      end
    end
  end

  // ring, pending events and the held clear
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_slot_q <= {SLOT_W{1'b0}};
      cnt_clr_valid_q <= 1'b0;
      cnt_clr_track_q <= {SLOT_W{1'b0}};
      cnt_clr_code_q <= {CODE_W{1'b0}};
      for (idx = 0; idx < FRAME_LEN; idx = idx + 1) begin
        cnt_ring_q[idx] <= {RING_W{1'b0}};
        cnt_pend_q[idx] <= {EVT_W{1'b0}};
      end
    end else begin
      cnt_slot_q <= cnt_slot_q + 1'b1;
      cnt_ring_q[0] <= cnt_head_next;
      for (idx = 1; idx < FRAME_LEN; idx = idx + 1) cnt_ring_q[idx] <= cnt_ring_q[idx-1];
      for (idx = 0; idx < FRAME_LEN; idx = idx + 1) begin
        if (cnt_slot_q == idx[SLOT_W-1:0]) cnt_pend_q[idx] <= {EVT_W{1'b0}};
        else cnt_pend_q[idx] <= cnt_pend_q[idx] | cnt_event_all[idx*EVT_W+:EVT_W];
      end
      if (cnt_clear && !cnt_clear_now) begin
        cnt_clr_valid_q <= 1'b1;
        cnt_clr_track_q <= cnt_clear_track;
        cnt_clr_code_q  <= cnt_clear_code;
      end else if (cnt_clear_held) begin
        cnt_clr_valid_q <= 1'b0;
      end
    end
  end

  // A read is answered when its track is at the head, with the updated count.
  assign cnt_read_now = (cnt_rd_req && (cnt_rd_track == cnt_slot_q)) ||
      (cnt_rd_valid_q && (cnt_rd_track_q == cnt_slot_q));
  assign cnt_read_code = cnt_rd_req ? cnt_rd_code : cnt_rd_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rd_valid_q <= 1'b0;
      cnt_rd_track_q <= {SLOT_W{1'b0}};
      cnt_rd_code_q <= {CODE_W{1'b0}};
      cnt_rd_ack <= 1'b0;
      cnt_rdata <= {TRK_CNT_W{1'b0}};
    end else begin
      if (cnt_rd_req) begin
        cnt_rd_track_q <= cnt_rd_track;
        cnt_rd_code_q  <= cnt_rd_code;
      end
      cnt_rd_valid_q <= (cnt_rd_req || cnt_rd_valid_q) && !cnt_read_now;
      cnt_rd_ack <= cnt_read_now;
      if (cnt_read_now) cnt_rdata <= cnt_head_next[cnt_read_code*TRK_CNT_W+:TRK_CNT_W];
    end
  end

endmodule
