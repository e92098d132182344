# The scheduler reads each segment beat by beat in consecutive cycles and
# pops it with its last beat, writes every beat read into the return FIFO
# with its data, track and beat index, writes TIMEOUT segments empty, and
# never overruns the FIFO. Every beat of a segment carries the same TUSER,
# and a track keeps its row base while it has a segment in the row being
# sent or segments of its old sector in its ring. The old and middle counts
# stay within the ring, and a middle sector waits only behind old segments.
# A track that joins with a found position takes a base beyond every row
# started before the pass's first found track joined, for passes whose next
# row stays below 4095.
# No track or lane index leaves the built range. One lane of two tracks, with
# free ring state, framing state and TREADY. The cover task shows a sent and
# a TIMEOUT segment written whole, a rejoining track that waits for its base,
# one that takes it after its old sector's last segment, a found track that
# takes its base after rows of flywheeled tracks alone, and a middle sector
# that takes its base behind a third join.
[tasks]
prove base
cover base

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
base: read_slang -D FORMAL -I . -G NUM_LANES=1 -G TRACKS_PER_LANE=2 rft_out_status.v rft_out_stream.v rft_out.v rft_fv_out.sv --top rft_fv_out
prep -top rft_fv_out

[files]
rtl/include/rft_defs.vh
rtl/top/rft_out_status.v
rtl/top/rft_out_stream.v
rtl/top/rft_out.v
dv/formal/rft_fv_out.sv
