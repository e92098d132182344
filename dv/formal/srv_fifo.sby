# Every servo record that finds room leaves the stream once, unchanged and in
# its head's order, a record is dropped exactly when its own head holds two,
# the round-robin choice follows the rule, and the port keeps the AXI4-Stream
# hold rule under any TREADY. The proof is unbounded (k-induction). The cover
# task shows a watched record delivered after a stall.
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
read_slang -D FORMAL -I . rft_srv_out.v rft_fv_srv_out.sv --top rft_fv_srv_out
prep -top rft_fv_srv_out

[files]
rtl/include/rft_servo.vh
rtl/servo/rft_srv_out.v
dv/formal/rft_fv_srv_out.sv
