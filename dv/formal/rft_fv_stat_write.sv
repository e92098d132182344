// Proof harness of the solver's store port, with every input free after reset
module rft_fv_stat_write #(
    parameter int TRACKS_PER_LANE = 4
) (
    input logic                           clk,
    input logic [                    1:0] eq_track,
    input logic [    TRACKS_PER_LANE-1:0] stat_ctx_en,
    input logic                           turn_pend,
    input logic [                    4:0] turn_refresh,
    input logic [                    3:0] turn_ctx,
    input logic [                  185:0] turn_moments,
    input logic [TRACKS_PER_LANE*2*9-1:0] stat_delta,
    input logic [ TRACKS_PER_LANE*24-1:0] stat_commit_target,
    input logic [    TRACKS_PER_LANE-1:0] lregs_ctx_reset,
    input logic [                    7:0] pstore_stat_p1,
    input logic [                    7:0] pstore_stat_p2,
    input logic [                    7:0] pstore_stat_add,
    input logic [                    7:0] pstore_stat_weight,
    input logic [                    9:0] pstore_stat_tb0,
    input logic [                    9:0] pstore_stat_tb1
);

  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic [1:0] solve_track;
  logic solve_take;
  logic solve_lock;
  logic solve_refresh_read;
  logic [3:0] stat_rd_ctx;
  logic stat_ps_we;
  logic [1:0] stat_ps_track;
  logic [3:0] stat_ps_ctx;
  logic [7:0] stat_ps_p1;
  logic [7:0] stat_ps_p2;
  logic [7:0] stat_ps_add;
  logic [7:0] stat_ps_weight;
  logic [9:0] stat_ps_tb0;
  logic [9:0] stat_ps_tb1;
  logic stat_singular;
  logic [1:0] stat_singular_track;

  rft_stat_solve #(
      .TRACKS_PER_LANE(TRACKS_PER_LANE)
  ) u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .eq_track(eq_track),
      .stat_ctx_en(stat_ctx_en),
      .turn_pend(turn_pend),
      .turn_refresh(turn_refresh),
      .turn_ctx(turn_ctx),
      .turn_moments(turn_moments),
      .stat_delta(stat_delta),
      .stat_commit_target(stat_commit_target),
      .lregs_ctx_reset(lregs_ctx_reset),
      .pstore_stat_p1(pstore_stat_p1),
      .pstore_stat_p2(pstore_stat_p2),
      .pstore_stat_add(pstore_stat_add),
      .pstore_stat_weight(pstore_stat_weight),
      .pstore_stat_tb0(pstore_stat_tb0),
      .pstore_stat_tb1(pstore_stat_tb1),
      .solve_track(solve_track),
      .solve_take(solve_take),
      .solve_lock(solve_lock),
      .solve_refresh_read(solve_refresh_read),
      .stat_rd_ctx(stat_rd_ctx),
      .stat_ps_we(stat_ps_we),
      .stat_ps_track(stat_ps_track),
      .stat_ps_ctx(stat_ps_ctx),
      .stat_ps_p1(stat_ps_p1),
      .stat_ps_p2(stat_ps_p2),
      .stat_ps_add(stat_ps_add),
      .stat_ps_weight(stat_ps_weight),
      .stat_ps_tb0(stat_ps_tb0),
      .stat_ps_tb1(stat_ps_tb1),
      .stat_singular(stat_singular),
      .stat_singular_track(stat_singular_track)
  );

  // a store write comes only from a running job that no context reset has dropped
  a_write_from_job :
  assert property (@(posedge clk) !rst_n || !stat_ps_we ||
      (u_solve.job_active && !u_solve.job_dead));

endmodule
