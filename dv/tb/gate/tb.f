// Top-level testbench around the gate-level netlist of one lane and the servo, ports only.
// make netlist-sim adds the netlist and the cell models.
-F ../../../rtl/sim.f
+incdir+../../../rtl/include
+incdir+..
+define+RFT_TB_PORTS_ONLY
rft_rdc.sv
../rft_tb_apb_if.sv
../rft_tb_pkg.sv
../rft_tb_mon.sv
../rft_tb_ppp_mon.sv
../rft_tb_cov.sv
../rft_tb_servo_cov.sv
../rft_tb_top.sv
