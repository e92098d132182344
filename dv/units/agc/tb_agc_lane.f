// Lane testbench of the gain loop
-F ../../../rtl/rft_rdc.f
-F ../../../rtl/sim.f
../../checkers/rft_chk_slot.sv
../../checkers/rft_chk_agc.sv
../../checkers/rft_chk_tdet.sv
../../checkers/rft_chk_fe.sv
rft_agc_lane_bind.sv
tb_agc_lane.sv
