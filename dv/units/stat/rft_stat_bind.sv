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
    .stat_mu_p2      (stat_mu_p2),
    .stat_mu         (stat_mu),
    .stat_k          (stat_k),
    .stat_target     (stat_target),
    .lregs_det_target(lregs_det_target),
    .stat_used       (stat_used),
    .stat_singular   (u_solve.stat_singular),
    .stat_ctx_en     (stat_ctx_en),
    .stat_pend_valid (stat_pend_valid),
    .stat_refresh    (stat_refresh),
    .turn_start      (u_solve.turn_start),
    .turn_track      (u_solve.turn_track),
    .job_start       (u_solve.job_start),
    .job_has_refresh (u_solve.job_has_refresh),
    .job_active      (u_solve.job_active)
);
