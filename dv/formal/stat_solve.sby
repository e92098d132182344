# Solver turns of the statistics engine at two frames per turn: each slot's
# turn comes in its own slot and exactly once every 16 * TURN_FRAMES cycles,
# from reset with the slots starting anywhere. Bounded proof of depth 72,
# which covers the first turn of every slot and a full round after it.
[options]
mode bmc
depth 72

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . rft_stat_turn.v rft_fv_stat_turn.sv --top rft_fv_stat_turn
prep -top rft_fv_stat_turn

[files]
rtl/include/rft_defs.vh
rtl/lane/rft_stat_turn.v
dv/formal/rft_fv_stat_turn.sv
