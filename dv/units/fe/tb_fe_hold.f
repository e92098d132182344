// Front-end offset code on held words
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_slot.sv
../../checkers/rft_chk_fe.sv
rft_fe_bind.sv
tb_fe_hold.sv
