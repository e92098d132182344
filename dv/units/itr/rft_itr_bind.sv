// Binds the timing recovery checker into every rft_itr
bind rft_itr rft_chk_itr #(
    .TRACKS_PER_LANE(TRACKS_PER_LANE)
) u_chk_itr (
    .clk(clk),
    .rst_n(rst_n),
    .agc_track(agc_track),
    .itr_valid(itr_valid),
    .itr_track(itr_track),
    .itr_sample(itr_sample),
    .itr_flags(itr_flags),
    .itr_event(itr_event),
    .itr_event_track(itr_event_track),
    .itr_valid_s1(itr_valid_s1),
    .itr_enable_s1(itr_enable_s1),
    .itr_period_s1(itr_period_s1),
    .itr_run_r1(u_nco.itr_run_r1),
    .itr_acc_r1(u_nco.itr_acc_r1),
    .itr_go_r2(u_nco.itr_go_r2),
    .itr_q1_s2(u_nco.itr_q1_s2),
    .itr_q2_s2(u_nco.itr_q2_s2),
    .itr_cur_s2_vec({u_nco.itr_cur2_s2, u_nco.itr_cur1_s2, u_nco.itr_cur0_s2}),
    .itr_prev_s2_vec({u_nco.itr_prev1_s2, u_nco.itr_prev0_s2}),
    .itr_go_r3(u_nco.itr_go_r3),
    .itr_backlog_r3(u_nco.itr_backlog_r3),
    .itr_late_r3(u_nco.itr_late_r3),
    .itr_cur_r3(u_nco.itr_cur_r3),
    .itr_lost_r3(u_nco.itr_lost_r3),
    .itr_send_s3(u_nco.itr_send_s3),
    .itr_backlog_s3(u_nco.itr_backlog_s3),
    .itr_drop_s3(u_nco.itr_drop_s3)
);
