// Unit testbench of the gain unit
+incdir+..
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_slot.sv
../../checkers/rft_chk_agc.sv
rft_agc_bind.sv
tb_agc.sv
