// Unit testbench of the write formatter
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_wfmt.sv
rft_wfmt_bind.sv
tb_wfmt.sv
