// Lint waivers of the shipped build, each with its reason
`verilator_config

// Every module includes the whole set of shared widths and register offsets
// and uses only its own share of them. Verilator files such a warning under
// the including module, so make lint writes one waiver per name declared in
// rtl/include/*.vh (build/lint/include_params.vlt) and reads it with this file.

// The synchronizer output is a flop and, by design, the asynchronous reset of
// every other flop of the block.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/rft_reset_sync.v"

// Bits of the last macro column above WIDTH are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ram/rft_ram_*.v" -match "*tile_rd*data*"

// Coverage counts the shipped RTL only. The testbench, the checkers and the
// macro models are not measured.
coverage_off -file "*/rft_tb_*"
coverage_off -file "*/checkers/*"
coverage_off -file "*/units/*"
coverage_off -file "*/rtl/sim/*"
