// Post-processor unit testbench
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_ppp.sv
tb_ppp.sv
