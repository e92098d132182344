// Unit testbench of the lane counter ring
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_lregs_count.sv
rft_lregs_count_bind.sv
tb_lregs_count.sv
