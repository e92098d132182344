# Read after Verilator's own makefile by the Verilator builds of the Makefile.
# The testbench's initial block is one function of about 20 MB of C++ in the
# first file, which gcc takes minutes to optimize, so that file alone is
# compiled at -O0. The files include their header themselves, so the
# precompiled header, which holds the optimization level, is not used.
%___024root__0.o: override OPT_FAST = -O0
VK_PCH_I_FAST :=
VK_PCH_I_SLOW :=
