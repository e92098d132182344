// APB completer across a block reset
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_ctrl.sv
rft_ctrl_bind.sv
tb_ctrl_reset.sv
