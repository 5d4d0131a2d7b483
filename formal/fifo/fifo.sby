[tasks]
depth4
depth3
depth1

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
depth4: read_slang -D FORMAL -G Depth=4 -G Width=4 --top lmj_fifo_formal lmj_pkg.sv lmj_fifo.sv lmj_fifo_formal.sv
depth3: read_slang -D FORMAL -G Depth=3 -G Width=4 --top lmj_fifo_formal lmj_pkg.sv lmj_fifo.sv lmj_fifo_formal.sv
depth1: read_slang -D FORMAL -G Depth=1 -G Width=4 --top lmj_fifo_formal lmj_pkg.sv lmj_fifo.sv lmj_fifo_formal.sv
prep -top lmj_fifo_formal

[files]
rtl/lmj_pkg.sv
rtl/common/lmj_fifo.sv
formal/fifo/lmj_fifo_formal.sv
