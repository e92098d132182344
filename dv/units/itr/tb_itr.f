// Unit testbench of the timing recovery
+incdir+..
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_itr.sv
rft_itr_bind.sv
tb_itr.sv
