// Top-level testbench
-F ../../rtl/rft_rdc.f
-F ../../rtl/sim.f
+incdir+.
../checkers/rft_chk_slot.sv
../checkers/rft_chk_ctrl.sv
../checkers/rft_chk_lregs.sv
../checkers/rft_chk_wfmt.sv
../checkers/rft_chk_lregs_count.sv
../checkers/rft_chk_fe.sv
../checkers/rft_chk_agc.sv
../checkers/rft_chk_tdet.sv
../checkers/rft_chk_eq.sv
../checkers/rft_chk_acs.sv
../checkers/rft_chk_pstore.sv
../checkers/rft_chk_stat.sv
../checkers/rft_chk_itr.sv
../checkers/rft_chk_pqual.sv
../units/itr/rft_itr_bind.sv
../checkers/rft_chk_frm.sv
../checkers/rft_chk_ppp.sv
../checkers/rft_chk_segbuf.sv
../checkers/rft_chk_out.sv
../checkers/rft_chk_ram_1r1w.sv
../checkers/rft_chk_sova_back.sv
../checkers/rft_chk_top_dec.sv
../checkers/rft_chk_top_stream.sv
../checkers/rft_chk_srv_cond.sv
../checkers/rft_chk_srv_pulse.sv
../checkers/rft_chk_srv_div.sv
../checkers/rft_chk_srv_pos.sv
../checkers/rft_chk_srv_frame.sv
../checkers/rft_chk_srv_lpos.sv
../checkers/rft_chk_srv_out.sv
../checkers/rft_chk_srv_regs.sv
rft_tb_apb_if.sv
rft_tb_pkg.sv
rft_tb_mon.sv
rft_tb_ppp_mon.sv
rft_tb_bind.sv
rft_tb_cov.sv
rft_tb_servo_cov.sv
rft_tb_top.sv
