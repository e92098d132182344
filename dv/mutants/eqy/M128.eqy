# M128: the sums field reaches past the top of the data word, and the bits
# past the top are neither stored nor read, because the sums unit's ports keep
# their own width. The gate is read with -Wno-range-oob, because the reader
# refuses the select past the top that the simulator takes.
[gold]
read_slang -I gold/rtl/include gold/rtl/servo/rft_srv_frame.v gold/rtl/servo/rft_srv_burst.v gold/rtl/servo/rft_srv_search.v gold/rtl/servo/rft_srv_lock.v gold/rtl/servo/rft_srv_close.v gold/rtl/servo/rft_srv_sums.v gold/rtl/servo/rft_srv_acc.v gold/rtl/servo/rft_srv_weights.v --top rft_srv_frame
prep -top rft_srv_frame
memory_map

[gate]
read_slang -Wno-range-oob -I gate/rtl/include gate/rtl/servo/rft_srv_frame.v gate/rtl/servo/rft_srv_burst.v gate/rtl/servo/rft_srv_search.v gate/rtl/servo/rft_srv_lock.v gate/rtl/servo/rft_srv_close.v gate/rtl/servo/rft_srv_sums.v gate/rtl/servo/rft_srv_acc.v gate/rtl/servo/rft_srv_weights.v --top rft_srv_frame
prep -top rft_srv_frame
memory_map

[strategy sat]
use sat
depth 5
