rtl/common/lmj_ram_pkg.sv
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_ram_macro.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
rtl/common/lmj_ram_check.sv
rtl/common/lmj_ram_sp.sv
rtl/common/lmj_fifo_sram.sv
rtl/common/lmj_fifo.sv
rtl/lane/lmj_seq_pkg.sv
rtl/lane/lmj_seq_queue.sv
rtl/lane/lmj_seq_fetch.sv
rtl/lane/lmj_seq_walk.sv
rtl/lane/lmj_sequencer.sv
-f rtl/macros/macros.f
dv/sequencer/tb_sequencer.sv
