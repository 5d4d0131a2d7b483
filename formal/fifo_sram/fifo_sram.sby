[tasks]
depth16
depth32

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
depth16: read_slang -D FORMAL -G Depth=16 -G Width=2 -G UseSram=1 --top lmj_fifo_formal lmj_pkg.sv lmj_ram_pkg.sv lmj_secded_pkg.sv lmj_secded_enc.sv lmj_secded_dec.sv lmj_ram_check.sv lmj_ram_sp.sv lmj_fifo_sram.sv lmj_fifo.sv lmj_fifo_formal.sv
depth32: read_slang -D FORMAL -G Depth=32 -G Width=2 -G UseSram=1 --top lmj_fifo_formal lmj_pkg.sv lmj_ram_pkg.sv lmj_secded_pkg.sv lmj_secded_enc.sv lmj_secded_dec.sv lmj_ram_check.sv lmj_ram_sp.sv lmj_fifo_sram.sv lmj_fifo.sv lmj_fifo_formal.sv
prep -top lmj_fifo_formal

[files]
rtl/lmj_pkg.sv
rtl/common/lmj_ram_pkg.sv
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
rtl/common/lmj_ram_check.sv
rtl/common/lmj_ram_sp.sv
rtl/common/lmj_fifo_sram.sv
rtl/common/lmj_fifo.sv
formal/fifo/lmj_fifo_formal.sv
