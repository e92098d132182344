# M039: the wider sign extension of y is cut back to ERR_W bits
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_tdet.v --top rft_tdet
prep -top rft_tdet
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_tdet.v --top rft_tdet
prep -top rft_tdet
memory_map

[strategy sat]
use sat
depth 5
