rtl/common/lmj_ram_pkg.sv
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_fifo_sram.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/common/lmj_ram_macro.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
rtl/common/lmj_ram_check.sv
rtl/common/lmj_ram_sp.sv
-f rtl/macros/macros.f
rtl/lane/lmj_tables_pkg.sv
rtl/lane/lmj_ac_pkg.sv
rtl/lane/lmj_ac_coder.sv
rtl/lane/lmj_pass_slope.sv
rtl/lane/lmj_pass_recorder.sv
rtl/lane/lmj_stream_writer.sv
rtl/lane/lmj_lane_coder.sv
rtl/lane/lmj_stream_arbiter.sv
dv/coder/lmj_coder_ref_pkg.sv
dv/coder/tb.sv
dv/coder/tb_recorder.sv
