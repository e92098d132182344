// Statistics engine with the parameter store, its checker and testbench
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_stat.sv
rft_stat_bind.sv
tb_stat.sv
