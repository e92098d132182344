// Unit testbench of the servo frame logic and LPOS framer
+incdir+..
+incdir+../../../rtl/include
../../../rtl/servo/rft_srv_acc.v
../../../rtl/servo/rft_srv_burst.v
../../../rtl/servo/rft_srv_close.v
../../../rtl/servo/rft_srv_frame.v
../../../rtl/servo/rft_srv_lock.v
../../../rtl/servo/rft_srv_search.v
../../../rtl/servo/rft_srv_sums.v
../../../rtl/servo/rft_srv_weights.v
../../../rtl/servo/rft_srv_lpos.v
../../checkers/rft_chk_srv_frame.sv
../../checkers/rft_chk_srv_lpos.sv
rft_srv_frame_bind.sv
tb_servo_frame.sv
