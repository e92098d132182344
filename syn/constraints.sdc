# Timing constraints of the read channel (units of the ASAP7 libraries: ps)

set clock_period 3000
set clock_port clk
set reset_port rst_n

create_clock -name core_clock -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clock]

# Hold margin
# The libraries carry no on-chip variation, so early delays on the clock tree
# and on the data paths are taken 5% fast. On the clock this covers local
# variation between the launch and capture branches below their common point
# (reconvergence pessimism removal gives the shared part back), and on the
# data it covers short paths running faster than the corner's tables. The
# 10 ps of uncertainty hold what does not scale with delay: tree jitter from
# supply noise, and the extraction's error on short wires. Period jitter moves
# no edge against itself, so it adds nothing here.
set hold_derate 0.95
set_timing_derate -early -clock -cell_delay $hold_derate
set_timing_derate -early -clock -net_delay $hold_derate
set_timing_derate -early -data -cell_delay $hold_derate
set_timing_derate -early -data -net_delay $hold_derate
set_clock_uncertainty -hold 10 [get_clocks core_clock]

# Every data port is registered on both sides of the interface, so it gets a
# fifth of the period outside the block for setup and none for hold.
set io_max [expr {0.2 * $clock_period}]
set io_min 0

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset input reaches only the synchronizer, which asserts at once and
# releases through two flops, so the input itself is never timed.
set_false_path -from [get_ports $reset_port]

# The synchronized reset net is buffered only at placement, so the
# asynchronous pins are not timed before it. The layout drops this exception
# after placement (syn/time_resets.tcl).
set_false_path -to [all_registers -async_pins]
