rtl/lmj_pkg.sv
rtl/common/lmj_ram_pkg.sv
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
rtl/common/lmj_ram_check.sv
rtl/common/lmj_ram_sp.sv
rtl/common/lmj_fifo_sram.sv
rtl/common/lmj_fifo.sv
dv/common/tb_random.sv
formal/fifo/lmj_fifo_formal.sv
formal/fifo/tb_fifo_stim.sv
formal/fifo/tb.sv
