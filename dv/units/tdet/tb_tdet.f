// Unit testbench of the tentative detector
+incdir+..
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_slot.sv
../../checkers/rft_chk_tdet.sv
rft_tdet_bind.sv
tb_tdet.sv
