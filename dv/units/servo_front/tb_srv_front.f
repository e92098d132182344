// Unit testbench of the servo front: conditioning, pulses, divider and position
+incdir+..
+incdir+../../../rtl/include
../../../rtl/servo/rft_srv_cond.v
../../../rtl/servo/rft_srv_pulse.v
../../../rtl/servo/rft_srv_div.v
../../../rtl/servo/rft_srv_pos.v
../../checkers/rft_chk_srv_cond.sv
../../checkers/rft_chk_srv_pulse.sv
../../checkers/rft_chk_srv_div.sv
../../checkers/rft_chk_srv_pos.sv
rft_srv_front_bind.sv
tb_srv_front.sv
