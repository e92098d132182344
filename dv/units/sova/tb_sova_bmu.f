// Detector front half with its checkers and testbench
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_acs.sv
../../checkers/rft_chk_pstore.sv
tb_sova_bmu.sv
