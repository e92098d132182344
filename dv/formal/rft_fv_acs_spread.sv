// Proof harness of the ACS ring: arbitrary metrics, restarts, valid words and resets
module rft_fv_acs_spread #(
    parameter int PM_W = 16,
    parameter int BM_W = 12
) (
    input logic               clk,
    input logic               reset_request,
    input logic               bmu_valid,
    input logic [        1:0] bmu_track,
    input logic [32*BM_W-1:0] bmu_metric,
    input logic [        7:0] bmu_y,
    input logic [        3:0] bmu_flags,
    input logic               bmu_restart,
    input logic [        3:0] bmu_delta_shift
);

  logic        started = 1'b0;
  logic        rst_n;
  logic        acs_valid;
  logic [ 1:0] acs_track;
  logic [15:0] acs_dec;
  logic [63:0] acs_delta;
  logic [ 7:0] acs_y;
  logic [ 3:0] acs_flags;
  logic [ 3:0] acs_best;

  // reset in the first cycle, then whenever the solver likes
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  rft_sova_acs #(
      .PM_W(PM_W),
      .BM_W(BM_W)
  ) u_acs (
      .clk(clk),
      .rst_n(rst_n),
      .bmu_valid(bmu_valid),
      .bmu_track(bmu_track),
      .bmu_metric(bmu_metric),
      .bmu_y(bmu_y),
      .bmu_flags(bmu_flags),
      .bmu_restart(bmu_restart),
      .bmu_delta_shift(bmu_delta_shift),
      .acs_valid(acs_valid),
      .acs_track(acs_track),
      .acs_dec(acs_dec),
      .acs_delta(acs_delta),
      .acs_y(acs_y),
      .acs_flags(acs_flags),
      .acs_best(acs_best)
  );

endmodule
