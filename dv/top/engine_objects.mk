# read by the make that Verilator runs for the top-level build, after its own makefile

# The testbench's main initial block becomes one coroutine of about 160,000 lines in the
# first root file, which took over four minutes to optimize, the longest step of the build.
# It is compiled without optimization and without the precompiled header, whose flags must
# match. With the other files at -O2, top-level tests run as fast as from the former -Os
# build. The settings override OPT_FAST of the command line and stay private to this object,
# so the shared header keeps its own flags.
Vtb___024root__0.o: private override OPT_FAST = -O0
Vtb___024root__0.o: private override VK_PCH_I_FAST =
