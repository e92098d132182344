# M020: the wider zero padding of the reset coefficients is cut back to COEF_SET_W bits
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_eq.v gold/rtl/lane/rft_eq_lms.v --top rft_eq
prep -top rft_eq
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_eq.v gate/rtl/lane/rft_eq_lms.v --top rft_eq
prep -top rft_eq
memory_map

[strategy sat]
use sat
depth 5
