# M038: every bit of the default is overwritten by the sector arm inputs at four tracks a lane, here at 2 tracks a lane
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_wfmt.v --top rft_wfmt -G TRACKS_PER_LANE=2
prep -top rft_wfmt
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_wfmt.v --top rft_wfmt -G TRACKS_PER_LANE=2
prep -top rft_wfmt
memory_map

[strategy sat]
use sat
depth 5
