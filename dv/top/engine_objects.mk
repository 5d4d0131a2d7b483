# read by the make that Verilator runs for the top-level build, after its own makefile

# The testbench's main initial block becomes one coroutine of about 160,000 lines, which
# took over four minutes to optimize, the longest step of the build. Which file holds it
# depends on how Verilator lays out the testbench (the root class, or the tb module's own
# class once the module exports a task to C), so the largest generated file is taken. It
# is compiled without optimization and without the precompiled header, whose flags must
# match. With the other files at -O2, top-level tests run as fast as from the former -Os
# build. The settings override OPT_FAST of the command line and stay private to this object,
# so the shared header keeps its own flags.
TOP_LARGEST_OBJECT := $(addsuffix .o,$(basename $(firstword $(shell ls -S Vtb*.cpp))))

$(TOP_LARGEST_OBJECT): private override OPT_FAST = -O0
$(TOP_LARGEST_OBJECT): private override VK_PCH_I_FAST =
