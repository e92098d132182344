# M014: the extra passes of the shift loop are overridden by the later write of the last ring entry or address no entry
# The macro models are the same in both designs, so they are compared at their pins.
[gold]
read_slang -I gold/rtl/include gold/rtl/lane/rft_sova_surv.v gold/rtl/ram/rft_ram_1r1w.v gold/rtl/sim/fakeregfile_128x64.v gold/rtl/sim/rft_sim_regfile.v --top rft_sova_surv --keep-hierarchy
blackbox fakeregfile_128x64*
prep -top rft_sova_surv
memory_map

[gate]
read_slang -I gate/rtl/include gate/rtl/lane/rft_sova_surv.v gate/rtl/ram/rft_ram_1r1w.v gate/rtl/sim/fakeregfile_128x64.v gate/rtl/sim/rft_sim_regfile.v --top rft_sova_surv --keep-hierarchy
blackbox fakeregfile_128x64*
prep -top rft_sova_surv
memory_map

[strategy sat]
use sat
depth 5
