// Unit testbench of the equalizer
+incdir+..
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_eq.sv
rft_eq_bind.sv
tb_eq.sv
