// One add-compare-select of the detector trellis, compared modulo 2^PM_W
module rft_sova_acs_unit #(
    parameter integer PM_W = 16,
    parameter integer BM_W = 12
) (
    acs_pm0,
    acs_pm1,
    acs_bm0,
    acs_bm1,
    acs_pm_new,
    acs_dec,
    acs_diff
);

  input wire [PM_W-1:0] acs_pm0;
  input wire [PM_W-1:0] acs_pm1;
  input wire [BM_W-1:0] acs_bm0;
  input wire [BM_W-1:0] acs_bm1;
  output wire [PM_W-1:0] acs_pm_new;
  output wire acs_dec;
  output wire [PM_W-1:0] acs_diff;

  wire [PM_W-1:0] acs_cand0 = acs_pm0 + {{(PM_W - BM_W) {1'b0}}, acs_bm0};
  wire [PM_W-1:0] acs_cand1 = acs_pm1 + {{(PM_W - BM_W) {1'b0}}, acs_bm1};

  // The wrapped difference is exact because candidates never spread over
  // half the modulo range; a tie keeps decision 0.
  assign acs_diff = acs_cand1 - acs_cand0;
  assign acs_dec = acs_diff[PM_W-1];
  assign acs_pm_new = acs_dec ? acs_cand1 : acs_cand0;

endmodule
