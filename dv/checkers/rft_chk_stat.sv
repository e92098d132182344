// Store writes, shared multipliers, context resets and the target bypass of the statistics engine
module rft_chk_stat #(
    parameter int TRACKS_PER_LANE = 4,
    parameter int NUM_CTX = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [                        1:0] eq_track,
    input logic                               stat_ps_we,
    input logic [                        1:0] stat_ps_track,
    input logic [        TRACKS_PER_LANE-1:0] lregs_ctx_reset,
    input logic [        TRACKS_PER_LANE-1:0] stat_tgt_en,
    input logic [     TRACKS_PER_LANE*32-1:0] stat_target,
    input logic [     TRACKS_PER_LANE*32-1:0] lregs_det_target,
    input logic [TRACKS_PER_LANE*NUM_CTX-1:0] stat_used,
    input logic [                        3:0] solve_b0_sel,
    input logic [                        2:0] solve_b1_sel,
    input logic [                        2:0] solve_b2_sel,
    input logic [                        3:0] solve_b3_sel,
    input logic [                        1:0] solve_sa_sel,
    input logic [                        2:0] solve_sb_sel
);

  // a solve or refresh writes in its own track's slot
  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stat_ps_we |-> stat_ps_track == eq_track);

  // the turn pattern keeps every shared multiplier to one job per cycle
  a_b0_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_b0_sel));
  a_b1_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_b1_sel));
  a_b2_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_b2_sel));
  a_b3_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_b3_sel));
  a_sa_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_sa_sel));
  a_sb_shared :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(solve_sb_sel));

  for (genvar trk = 0; trk < TRACKS_PER_LANE; trk++) begin : g_track
    // a context reset empties every context of its track at the next edge
    a_reset_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        lregs_ctx_reset[trk] |=> stat_used[trk*NUM_CTX+:NUM_CTX] == '0);

    // with target adaptation off the detector sees DET_TARGET unchanged
    a_target_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        !stat_tgt_en[trk] |-> stat_target[trk*32+:32] == lregs_det_target[trk*32+:32]);
  end

endmodule
