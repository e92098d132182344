# Every beat written into the scheduler's return FIFO leaves the stream
# exactly once, in order and unchanged, one credit goes back per entry, and
# the output register keeps the AXI4-Stream hold rule under any TREADY.
# The cover task shows a beat delivered after a stall.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . rft_out_stream.v rft_fv_out_stream.sv --top rft_fv_out_stream
prep -top rft_fv_out_stream

[files]
rtl/include/rft_defs.vh
rtl/top/rft_out_stream.v
dv/formal/rft_fv_out_stream.sv
