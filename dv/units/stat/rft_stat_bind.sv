// Checker of the statistics engine in its unit testbench
bind rft_stat rft_chk_stat #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_stat (
    .clk             (clk),
    .rst_n           (rst_n),
    .eq_track        (eq_track),
    .stat_ps_we      (stat_ps_we),
    .stat_ps_track   (stat_ps_track),
    .lregs_ctx_reset (lregs_ctx_reset),
    .stat_tgt_en     (stat_tgt_en),
    .stat_target     (stat_target),
    .lregs_det_target(lregs_det_target),
    .stat_used       (stat_used),
    .solve_b0_sel    (u_solve.solve_b0_sel),
    .solve_b1_sel    (u_solve.solve_b1_sel),
    .solve_b2_sel    (u_solve.solve_b2_sel),
    .solve_b3_sel    (u_solve.solve_b3_sel),
    .solve_sa_sel    (u_solve.solve_sa_sel),
    .solve_sb_sel    (u_solve.solve_sb_sel)
);
