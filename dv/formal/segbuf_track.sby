# A segment of a symbolic track is counted once, kept unoverwritten in its
# ring, shown at the head after exactly the segments written before it, and
# read from the addresses of its own beats, or refused whole when the ring is
# full. Two tracks per lane, a symbolic bit position of the watched segment.
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . -G TRACKS_PER_LANE=2 rft_segbuf.v rft_fv_segbuf.sv --top rft_fv_segbuf
prep -top rft_fv_segbuf

[files]
rtl/include/rft_defs.vh
rtl/lane/rft_segbuf.v
dv/formal/rft_fv_segbuf.sv
