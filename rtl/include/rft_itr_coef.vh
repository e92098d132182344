// Farrow coefficients of the timing recovery, written by
// dv/model/design_farrow.py. Do not edit.

localparam integer ITR_COEF_W = 14;
localparam integer ITR_COEF_FRAC = 12;

// order 0
localparam signed [ITR_COEF_W-1:0] ITR_C0_0 = 14'sd2490;
localparam signed [ITR_COEF_W-1:0] ITR_C0_1 = -14'sd586;
localparam signed [ITR_COEF_W-1:0] ITR_C0_2 = 14'sd144;

// order 1
localparam signed [ITR_COEF_W-1:0] ITR_C1_0 = 14'sd4877;
localparam signed [ITR_COEF_W-1:0] ITR_C1_1 = -14'sd319;
localparam signed [ITR_COEF_W-1:0] ITR_C1_2 = 14'sd105;

// order 2
localparam signed [ITR_COEF_W-1:0] ITR_C2_0 = -14'sd1845;
localparam signed [ITR_COEF_W-1:0] ITR_C2_1 = 14'sd2409;
localparam signed [ITR_COEF_W-1:0] ITR_C2_2 = -14'sd564;

// order 3
localparam signed [ITR_COEF_W-1:0] ITR_C3_0 = -14'sd3547;
localparam signed [ITR_COEF_W-1:0] ITR_C3_1 = 14'sd1487;
localparam signed [ITR_COEF_W-1:0] ITR_C3_2 = -14'sd656;
