// Detector unit testbench
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_sova_back.sv
tb_sova.sv
