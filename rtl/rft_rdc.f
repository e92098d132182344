// Shipped RTL of rft_rdc, written by make filelist
+incdir+include
lane/rft_agc.v
lane/rft_eq.v
lane/rft_eq_lms.v
lane/rft_fe.v
lane/rft_frm.v
lane/rft_frm_track.v
lane/rft_itr.v
lane/rft_itr_farrow.v
lane/rft_itr_loop.v
lane/rft_itr_nco.v
lane/rft_lane.v
lane/rft_lregs.v
lane/rft_lregs_count.v
lane/rft_lregs_track.v
lane/rft_ppp.v
lane/rft_ppp_corr.v
lane/rft_ppp_energy.v
lane/rft_pqual.v
lane/rft_pqual_recip.v
lane/rft_segbuf.v
lane/rft_sova.v
lane/rft_sova_acs.v
lane/rft_sova_acs_unit.v
lane/rft_sova_back.v
lane/rft_sova_bmu.v
lane/rft_sova_pstore.v
lane/rft_sova_retime.v
lane/rft_sova_surv.v
lane/rft_sova_tbk.v
lane/rft_stat.v
lane/rft_stat_solve.v
lane/rft_stat_tables.v
lane/rft_stat_turn.v
lane/rft_tdet.v
lane/rft_wfmt.v
lib/rft_reset_sync.v
ram/rft_ram_1r1w.v
servo/rft_servo.v
servo/rft_srv_acc.v
servo/rft_srv_burst.v
servo/rft_srv_close.v
servo/rft_srv_cond.v
servo/rft_srv_div.v
servo/rft_srv_frame.v
servo/rft_srv_lock.v
servo/rft_srv_lpos.v
servo/rft_srv_out.v
servo/rft_srv_pos.v
servo/rft_srv_pulse.v
servo/rft_srv_regs.v
servo/rft_srv_search.v
servo/rft_srv_sums.v
servo/rft_srv_weights.v
top/rft_ctrl.v
top/rft_out.v
top/rft_out_status.v
top/rft_out_stream.v
top/rft_rdc.v
