# The LMS never moves a main tap or the difference of the two taps beside
# it, and only a register write of the track's own tap changes them in the
# coefficient store, at 8, 10 and 14 taps with two tracks per lane. The
# cover task shows an LMS step and a main-tap write within 64 cycles.
[tasks]
taps8 proof
taps10 proof
taps14 proof
cover

[options]
proof: mode prove
proof: depth 6
cover: mode cover
cover: depth 64

[engines]
smtbmc yices

[script]
taps8: read_slang -D FORMAL -I . -G TRACKS_PER_LANE=2 -G FIR_TAPS=8 rft_eq_lms.v rft_eq.v rft_fv_eq_store.sv --top rft_fv_eq_store
taps10: read_slang -D FORMAL -I . -G TRACKS_PER_LANE=2 -G FIR_TAPS=10 rft_eq_lms.v rft_eq.v rft_fv_eq_store.sv --top rft_fv_eq_store
cover: read_slang -D FORMAL -I . -G TRACKS_PER_LANE=2 -G FIR_TAPS=10 rft_eq_lms.v rft_eq.v rft_fv_eq_store.sv --top rft_fv_eq_store
taps14: read_slang -D FORMAL -I . -G TRACKS_PER_LANE=2 -G FIR_TAPS=14 rft_eq_lms.v rft_eq.v rft_fv_eq_store.sv --top rft_fv_eq_store
prep -top rft_fv_eq_store

[files]
rtl/include/rft_defs.vh
rtl/include/rft_regmap.vh
rtl/lane/rft_eq_lms.v
rtl/lane/rft_eq.v
dv/formal/rft_fv_eq_store.sv
