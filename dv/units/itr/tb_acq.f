// Acquisition testbench: preamble qualifier and timing recovery together
+incdir+..
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_itr.sv
../../checkers/rft_chk_pqual.sv
rft_itr_bind.sv
rft_pqual_bind.sv
tb_acq.sv
