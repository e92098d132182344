// Register port testbench of rft_ctrl and one rft_lregs
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_ctrl.sv
../../checkers/rft_chk_lregs.sv
../../checkers/rft_chk_lregs_count.sv
rft_lregs_count_bind.sv
rft_regs_bind.sv
tb_regs_clear.sv
