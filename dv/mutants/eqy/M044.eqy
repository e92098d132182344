# M044: the wider sign extension of y is cut back to PPP_W_W bits
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_ppp_corr.v --top rft_ppp_corr
prep -top rft_ppp_corr
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_ppp_corr.v --top rft_ppp_corr
prep -top rft_ppp_corr
memory_map

[strategy sat]
use sat
depth 5
