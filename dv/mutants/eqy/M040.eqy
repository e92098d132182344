# M040: the wider zero extension of the frequency is cut back to FREQ_SUM_W bits
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_itr_loop.v --top rft_itr_loop
prep -top rft_itr_loop
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_itr_loop.v --top rft_itr_loop
prep -top rft_itr_loop
memory_map

[strategy sat]
use sat
depth 5
