// Front-end offset code testbench
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_slot.sv
../../checkers/rft_chk_fe.sv
rft_fe_bind.sv
tb_fe.sv
