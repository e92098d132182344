// Path-metric range, best state, slot order and step word of the ACS ring
module rft_chk_acs #(
    parameter int NUM_STATES = 16,
    parameter int PM_W = 16,
    parameter int BM_MAX = 4095
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         bmu_valid,
    input logic [                  1:0] bmu_track,
    input logic                         bmu_restart,
    input logic [  NUM_STATES*PM_W-1:0] acs_pm_a0,
    input logic [  NUM_STATES*PM_W-1:0] acs_pm_a1,
    input logic [  NUM_STATES*PM_W-1:0] acs_pm_a2,
    input logic [  NUM_STATES*PM_W-1:0] acs_pm_a3,
    input logic [NUM_STATES/4*PM_W-1:0] acs_quad_pm_a2,
    input logic [   NUM_STATES/4*2-1:0] acs_quad_idx_a2,
    input logic                         acs_valid,
    input logic [                  1:0] acs_track,
    input logic [                  3:0] acs_best,
    input logic                         acs_restart
);

  localparam int STATE_W = 4;
  localparam int SPREAD_MAX = STATE_W * BM_MAX;

  // Two states that agree in their n lowest bits share every ancestor n
  // steps back, so their metrics differ by at most (4 - n) * BM_MAX. Taken
  // over all pairs this is the inductive form of the spread bound. It also
  // pins every difference to its true value, because 12 * BM_MAX < 2^PM_W.
  function automatic logic pair_ok(input logic [NUM_STATES*PM_W-1:0] pm, input int u, input int v);
    logic signed [PM_W-1:0] diff;
    int common;
    int bound;
    common = 0;
    for (int bit_index = 0; bit_index < STATE_W; bit_index++) begin
      if (((u ^ v) & ((1 << (bit_index + 1)) - 1)) == 0) common = bit_index + 1;
    end
    bound = (STATE_W - common) * BM_MAX;
    diff  = pm[v*PM_W+:PM_W] - pm[u*PM_W+:PM_W];
    return !(int'(diff) > bound || int'(diff) < -bound);
  endfunction

  function automatic logic pm_bounded(input logic [NUM_STATES*PM_W-1:0] pm);
    pm_bounded = (3 * SPREAD_MAX < (1 << PM_W));
    for (int u = 0; u < NUM_STATES; u++) begin
      for (int v = u + 1; v < NUM_STATES; v++) begin
        if (!pair_ok(pm, u, v)) pm_bounded = 1'b0;
      end
    end
  endfunction

  // every pair within 4 * BM_MAX, which is below half the modulo range
  function automatic logic spread_pair_ok(input logic [NUM_STATES*PM_W-1:0] pm, input int u,
                                          input int v);
    logic signed [PM_W-1:0] diff;
    diff = pm[v*PM_W+:PM_W] - pm[u*PM_W+:PM_W];
    return (SPREAD_MAX < (1 << (PM_W - 1))) && int'(diff) <= SPREAD_MAX &&
        int'(diff) >= -SPREAD_MAX;
  endfunction

  function automatic logic pm_spread_ok(input logic [NUM_STATES*PM_W-1:0] pm);
    pm_spread_ok = 1'b1;
    for (int u = 0; u < NUM_STATES; u++) begin
      for (int v = u + 1; v < NUM_STATES; v++) begin
        if (!spread_pair_ok(pm, u, v)) pm_spread_ok = 1'b0;
      end
    end
  endfunction

  // Each group of four holds the lowest state of least metric among states
  // 4q to 4q+3 of the ring register that it was formed from, which now sits
  // in a2. This makes the best-state check inductive.
  function automatic logic quad_ok(input logic [NUM_STATES*PM_W-1:0] pm,
                                   input logic [NUM_STATES/4*PM_W-1:0] quad_pm,
                                   input logic [NUM_STATES/4*2-1:0] quad_idx, input int q);
    logic signed [PM_W-1:0] diff;
    int best;
    best = 0;
    for (int i = 1; i < 4; i++) begin
      diff = pm[(4*q+i)*PM_W+:PM_W] - pm[(4*q+best)*PM_W+:PM_W];
      if (diff < 0) best = i;
    end
    return quad_idx[q*2+:2] == best[1:0] && quad_pm[q*PM_W+:PM_W] == pm[(4*q+best)*PM_W+:PM_W];
  endfunction

  function automatic logic quads_ok(input logic [NUM_STATES*PM_W-1:0] pm,
                                    input logic [NUM_STATES/4*PM_W-1:0] quad_pm,
                                    input logic [NUM_STATES/4*2-1:0] quad_idx);
    quads_ok = 1'b1;
    for (int q = 0; q < NUM_STATES / 4; q++) begin
      if (!quad_ok(pm, quad_pm, quad_idx, q)) quads_ok = 1'b0;
    end
  endfunction

  // no state undercuts the best one, and no lower state ties with it
  function automatic logic best_against(input logic [NUM_STATES*PM_W-1:0] pm,
                                        input logic [3:0] best, input int s);
    logic signed [PM_W-1:0] diff;
    diff = pm[s*PM_W+:PM_W] - pm[best*PM_W+:PM_W];
    return !(diff < 0 || (diff == 0 && s < int'(best)));
  endfunction

  function automatic logic best_ok(input logic [NUM_STATES*PM_W-1:0] pm, input logic [3:0] best);
    best_ok = 1'b1;
    for (int s = 0; s < NUM_STATES; s++) begin
      if (!best_against(pm, best, s)) best_ok = 1'b0;
    end
  endfunction

`ifdef FORMAL
  // The solver takes one pair of states per proof task. A pair task assumes
  // the bound on a0 and proves the bound and the spread of one pair on a1,
  // the copy task proves that a2, a3 and a0 are delayed copies of a1, and
  // together they close the induction. With the bound assumed, a quad task
  // proves one group of four, and a best task, which also assumes the
  // groups, proves that one state does not undercut the best state.
`ifdef ACS_PROOF_U
  localparam int PROOF_U = `ACS_PROOF_U;
  localparam int PROOF_V = `ACS_PROOF_V;

  p_bounded_a0 :
  assume property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a0));
  a_pair_a1 :
  assert property (@(posedge clk) !rst_n || pair_ok(acs_pm_a1, PROOF_U, PROOF_V));
  a_spread_a1 :
  assert property (@(posedge clk) !rst_n || spread_pair_ok(acs_pm_a1, PROOF_U, PROOF_V));
`elsif ACS_PROOF_COPY
  logic [NUM_STATES*PM_W-1:0] shadow_a1;
  logic [NUM_STATES*PM_W-1:0] shadow_a2;
  logic [NUM_STATES*PM_W-1:0] shadow_a3;

  always_ff @(posedge clk) begin
    shadow_a1 <= acs_pm_a1;
    shadow_a2 <= acs_pm_a2;
    shadow_a3 <= acs_pm_a3;
  end

  a_copy_a2 :
  assert property (@(posedge clk) !rst_n || acs_pm_a2 == shadow_a1);
  a_copy_a3 :
  assert property (@(posedge clk) !rst_n || acs_pm_a3 == shadow_a2);
  a_copy_a0 :
  assert property (@(posedge clk) !rst_n || acs_pm_a0 == shadow_a3);
`elsif ACS_PROOF_QUAD
  localparam int PROOF_QUAD = `ACS_PROOF_QUAD;

  p_bounded_a1 :
  assume property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a1));
  p_bounded_a2 :
  assume property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a2));
  a_quad :
  assert property (@(posedge clk) !rst_n || quad_ok(
      acs_pm_a2, acs_quad_pm_a2, acs_quad_idx_a2, PROOF_QUAD
  ));
`else
  localparam int PROOF_BEST = `ACS_PROOF_BEST;

  p_bounded_a2 :
  assume property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a2));
  p_bounded_a3 :
  assume property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a3));
  p_quads :
  assume property (@(posedge clk) !rst_n || quads_ok(acs_pm_a2, acs_quad_pm_a2, acs_quad_idx_a2));
  a_best :
  assert property (@(posedge clk) !rst_n || best_against(acs_pm_a3, acs_best, PROOF_BEST));
`endif
`else
  a_bounded_a0 :
  assert property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a0));
  a_bounded_a1 :
  assert property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a1));
  a_bounded_a2 :
  assert property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a2));
  a_bounded_a3 :
  assert property (@(posedge clk) !rst_n || pm_bounded(acs_pm_a3));
  a_spread_a0 :
  assert property (@(posedge clk) !rst_n || pm_spread_ok(acs_pm_a0));
  a_spread_a1 :
  assert property (@(posedge clk) !rst_n || pm_spread_ok(acs_pm_a1));
  a_spread_a2 :
  assert property (@(posedge clk) !rst_n || pm_spread_ok(acs_pm_a2));
  a_spread_a3 :
  assert property (@(posedge clk) !rst_n || pm_spread_ok(acs_pm_a3));
  a_quads :
  assert property (@(posedge clk) !rst_n || quads_ok(acs_pm_a2, acs_quad_pm_a2, acs_quad_idx_a2));
  a_best :
  assert property (@(posedge clk) !rst_n || best_ok(acs_pm_a3, acs_best));

  // Every stage leaves reset with its own slot, so the slots advance from
  // the first cycle after reset. The age counts edges out of reset up to the
  // ACS depth. The start flag is set procedurally, so that a run from random
  // flop values cannot fire at the first edge, before anything was reset.
  localparam int ACS_DEPTH = 3;
  bit chk_started;
  int chk_age;

  initial begin
    chk_started = 1'b0;
    @(posedge clk);
    chk_started = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_age <= 0;
    else if (chk_age < ACS_DEPTH) chk_age <= chk_age + 1;
  end

  // slot order, and the step word three stages behind the branch metrics
  a_bmu_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started && chk_age > 0 |-> bmu_track == $past(
      bmu_track
  ) + 2'd1);
  a_acs_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started |-> acs_track == bmu_track + 2'd1);
  a_acs_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started && chk_age == ACS_DEPTH |-> acs_valid == $past(
      bmu_valid, ACS_DEPTH
  ) && acs_restart == $past(
      bmu_restart, ACS_DEPTH
  ));
  a_acs_word_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_started && chk_age < ACS_DEPTH |-> !acs_valid && acs_restart);
  a_quiet_in_reset :
  assert property (@(posedge clk) chk_started && !rst_n && $past(
      !rst_n
  ) |-> !bmu_valid && !acs_valid);

  // a track's metrics hold without a step and clear on a restart
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bmu_valid && !bmu_restart |=> acs_pm_a1 == $past(
      acs_pm_a0
  ));
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !bmu_valid && bmu_restart |=> acs_pm_a1 == '0);

  c_restart_step :
  cover property (@(posedge clk) disable iff (!rst_n) bmu_valid && bmu_restart);
  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      bmu_valid && acs_pm_a0[PM_W-1] ##1 !acs_pm_a1[PM_W-1]);
  c_best_high :
  cover property (@(posedge clk) disable iff (!rst_n) acs_valid && acs_best == 4'd15);
`endif

endmodule

bind rft_sova_acs rft_chk_acs #(
    .PM_W  (PM_W),
    .BM_MAX((1 << BM_W) - 1)
) u_chk_acs (
    .clk(clk),
    .rst_n(rst_n),
    .bmu_valid(bmu_valid),
    .bmu_track(bmu_track),
    .bmu_restart(bmu_restart),
    .acs_pm_a0(acs_pm_a0),
    .acs_pm_a1(acs_pm_a1),
    .acs_pm_a2(acs_pm_a2),
    .acs_pm_a3(acs_pm_a3),
    .acs_quad_pm_a2(acs_quad_pm_a2),
    .acs_quad_idx_a2(acs_quad_idx_a2),
    .acs_valid(acs_valid),
    .acs_track(acs_track),
    .acs_best(acs_best),
    .acs_restart(acs_restart)
);
