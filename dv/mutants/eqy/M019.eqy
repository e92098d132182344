# M019: the added upper bit of the step wire between two submodules is neither driven nor read
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_itr.v gold/rtl/lane/rft_itr_loop.v gold/rtl/lane/rft_itr_nco.v gold/rtl/lane/rft_itr_farrow.v --top rft_itr
prep -top rft_itr
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_itr.v gate/rtl/lane/rft_itr_loop.v gate/rtl/lane/rft_itr_nco.v gate/rtl/lane/rft_itr_farrow.v --top rft_itr
prep -top rft_itr
memory_map

[strategy sat]
use sat
depth 5
