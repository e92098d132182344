// Register requests, slot order, commits and context resets of the parameter store
module rft_chk_pstore #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int NUM_CTX = 16,
    parameter int CTX_W = 32,
    parameter int PAIR_W = 20,
    parameter int ACK_BOUND = 9
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                1:0] eq_track,
    input logic [TRACKS_PER_LANE-1:0] lregs_ctx_reset,
    input logic                       pstore_reset_hit,
    input logic                       pstore_req,
    input logic                       pstore_reg_ack,
    input logic                       pstore_pend_commit,
    input logic                       pstore_pend_read,
    input logic                       upd_valid,
    input logic [                1:0] upd_track,
    input logic                       pstore_wr_en,
    input logic [                3:0] pstore_wr_ctx,
    input logic [          CTX_W-1:0] pstore_wr_ctx_data,
    input logic [         PAIR_W-1:0] pstore_wr_tb_data,
    input logic [  NUM_CTX*CTX_W-1:0] pstore_ctx_q3,
    input logic [  NUM_CTX*CTX_W-1:0] pstore_ctx_next,
    input logic [ NUM_CTX*PAIR_W-1:0] pstore_tb_q3,
    input logic [ NUM_CTX*PAIR_W-1:0] pstore_tb_next
);

  localparam int FRAME_LEN = 4;
  localparam int PRED_W = 8;
  localparam int ADD_W = 8;
  localparam int WEIGHT_LSB = 2 * PRED_W + ADD_W;
  localparam int WEIGHT_W = CTX_W - WEIGHT_LSB;
  localparam int TB_W = PAIR_W / 2;

  logic pstore_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pstore_busy <= 1'b0;
    else if (pstore_req) pstore_busy <= 1'b1;
    else if (pstore_reg_ack) pstore_busy <= 1'b0;
  end

  // contexts whose entry changes at the write point
  function automatic logic [NUM_CTX-1:0] changed_contexts(
      input logic [NUM_CTX*CTX_W-1:0] ctx_old, input logic [NUM_CTX*CTX_W-1:0] ctx_new,
      input logic [NUM_CTX*PAIR_W-1:0] tb_old, input logic [NUM_CTX*PAIR_W-1:0] tb_new);
    for (int c = 0; c < NUM_CTX; c++) begin
      changed_contexts[c] = (ctx_old[c*CTX_W+:CTX_W] != ctx_new[c*CTX_W+:CTX_W]) ||
          (tb_old[c*PAIR_W+:PAIR_W] != tb_new[c*PAIR_W+:PAIR_W]);
    end
  endfunction

  logic [NUM_CTX-1:0] pstore_changed;
  assign pstore_changed = changed_contexts(
      pstore_ctx_q3, pstore_ctx_next, pstore_tb_q3, pstore_tb_next
  );

  // the lane register block keeps one request outstanding
  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) pstore_req |-> !pstore_busy);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pstore_reg_ack |-> pstore_busy);
  // A commit that meets an engine write of its track waits a frame more
  a_ack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pstore_req |-> ##[1:ACK_BOUND] pstore_reg_ack);
  a_pending_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(pstore_pend_commit && pstore_pend_read));

  // The slot at the detector input advances from the first cycle after
  // reset, so the check starts at the second edge out of reset. The start
  // flag is set procedurally, so that a run from random flop values cannot
  // fire at the first edge, before anything was reset.
  bit   chk_started;
  logic chk_out_of_reset;

  initial begin
    chk_started = 1'b0;
    @(posedge clk);
    chk_started = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_out_of_reset <= 1'b0;
    else chk_out_of_reset <= 1'b1;
  end

  // slot-locked write point, engine writes in their own slot
  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started && chk_out_of_reset |-> eq_track == $past(
      eq_track
  ) + 2'd1);
  a_upd_slot :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> upd_track == eq_track);

  // a write replaces one context and both of its branches in the same cycle
  a_one_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pstore_reset_hit |-> (pstore_changed & ~(pstore_wr_en ? (NUM_CTX'(1) << pstore_wr_ctx) : '0)) == '0);
  a_whole_context :
  assert property (@(posedge clk) disable iff (!rst_n) pstore_wr_en && !pstore_reset_hit |->
      pstore_ctx_next[pstore_wr_ctx*CTX_W+:CTX_W] == pstore_wr_ctx_data &&
      pstore_tb_next[pstore_wr_ctx*PAIR_W+:PAIR_W] == pstore_wr_tb_data);

  // A context reset zeroes both taps of every context, gives all contexts
  // one additive term and one weight, and gives both branches of a context
  // one constant. The values themselves are compared with the model by the
  // detector and engine testbenches.
  function automatic logic euclid_equivalent(input logic [NUM_CTX*CTX_W-1:0] ctx,
                                             input logic [NUM_CTX*PAIR_W-1:0] tb);
    euclid_equivalent = 1'b1;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx[c*CTX_W+:2*PRED_W] != '0) euclid_equivalent = 1'b0;
      if (ctx[c*CTX_W+2*PRED_W+:ADD_W+WEIGHT_W] != ctx[2*PRED_W+:ADD_W+WEIGHT_W])
        euclid_equivalent = 1'b0;
      if (tb[c*PAIR_W+:TB_W] != tb[c*PAIR_W+TB_W+:TB_W]) euclid_equivalent = 1'b0;
    end
  endfunction

  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n) pstore_reset_hit |-> euclid_equivalent(
      pstore_ctx_next, pstore_tb_next
  ));

  // Reset pulses that the store still owes, kept by the checker. A pulse is
  // applied in its track's slot within one frame, and never without a pulse.
  logic [TRACKS_PER_LANE-1:0] chk_reset_wait;
  logic [TRACKS_PER_LANE-1:0] chk_reset_applied;

  always_comb begin
    chk_reset_applied = '0;
    if (pstore_reset_hit && eq_track < TRACKS_PER_LANE) chk_reset_applied[eq_track] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_reset_wait <= '0;
    else chk_reset_wait <= (chk_reset_wait & ~chk_reset_applied) | lregs_ctx_reset;
  end

  a_reset_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      pstore_reset_hit |-> eq_track < TRACKS_PER_LANE && chk_reset_wait[eq_track]);

  for (genvar t = 0; t < TRACKS_PER_LANE; t++) begin : g_reset
    a_reset_in_frame :
    assert property (@(posedge clk) disable iff (!rst_n)
        lregs_ctx_reset[t] |=> ##[0:FRAME_LEN-1] chk_reset_applied[t]);
  end

  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) pstore_pend_commit && pstore_wr_en);
  c_read_back :
  cover property (@(posedge clk) disable iff (!rst_n) pstore_pend_read ##1 pstore_reg_ack);
  c_reset_over_commit :
  cover property (@(posedge clk) disable iff (!rst_n) pstore_reset_hit && pstore_wr_en);

endmodule

bind rft_sova_pstore rft_chk_pstore #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_pstore (
    .clk(clk),
    .rst_n(rst_n),
    .eq_track(eq_track),
    .lregs_ctx_reset(lregs_ctx_reset),
    .pstore_reset_hit(pstore_reset_hit),
    .pstore_req(pstore_req),
    .pstore_reg_ack(pstore_reg_ack),
    .pstore_pend_commit(pstore_pend_commit),
    .pstore_pend_read(pstore_pend_read),
    .upd_valid(upd_valid),
    .upd_track(upd_track),
    .pstore_wr_en(pstore_wr_en),
    .pstore_wr_ctx(pstore_wr_ctx),
    .pstore_wr_ctx_data(pstore_wr_ctx_data),
    .pstore_wr_tb_data(pstore_wr_tb_data),
    .pstore_ctx_q3(pstore_ctx_q3),
    .pstore_ctx_next(pstore_ctx_next),
    .pstore_tb_q3(pstore_tb_q3),
    .pstore_tb_next(pstore_tb_next)
);
