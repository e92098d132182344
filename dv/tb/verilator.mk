# Read after Verilator's own makefile by the Verilator builds of the Makefile.
# The testbench's initial block is one function of about 20 MB of C++ in the
# first file, which gcc takes many minutes to optimize, so that file alone is
# compiled at -O0. It is the root's first file, or the top module's own where
# Verilator keeps the top out of the root, as it does in the coverage build.
# The files include their header themselves, so the precompiled header, which
# holds the optimization level, is not used.
%___024root__0.o: override OPT_FAST = -O0
%_rft_tb_top__0.o: override OPT_FAST = -O0
VK_PCH_I_FAST :=
VK_PCH_I_SLOW :=
