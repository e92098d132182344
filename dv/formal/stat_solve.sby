# Solver of the statistics engine. The turn task takes the turn counter alone
# at two frames per turn: each slot's turn comes in its own slot and exactly
# once every 16 * TURN_FRAMES cycles, from reset with the slots starting
# anywhere, as a bounded proof of depth 72, which covers the first turn of
# every slot and a full round after it. The write task takes the whole solver
# with free inputs and proves by induction that a store write comes only from
# a running job that no context reset has dropped.
[tasks]
turn
write

[options]
turn: mode bmc
turn: depth 72
write: mode prove
write: depth 4

[engines]
smtbmc yices

[script]
turn: read_slang -D FORMAL -I . rft_stat_turn.v rft_fv_stat_turn.sv --top rft_fv_stat_turn
turn: prep -top rft_fv_stat_turn
write: read_slang -D FORMAL -I . rft_stat_turn.v rft_stat_tables.v rft_stat_solve.v rft_fv_stat_write.sv --top rft_fv_stat_write
write: prep -top rft_fv_stat_write

[files]
rtl/include/rft_defs.vh
rtl/lane/rft_stat_turn.v
rtl/lane/rft_stat_tables.v
rtl/lane/rft_stat_solve.v
dv/formal/rft_fv_stat_turn.sv
dv/formal/rft_fv_stat_write.sv
