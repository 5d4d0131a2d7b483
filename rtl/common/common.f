rtl/lmj_pkg.sv
rtl/common/lmj_ram_pkg.sv
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_rst_sync.sv
rtl/common/lmj_ram_macro.sv
rtl/common/lmj_regfile_macro.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
rtl/common/lmj_ram_check.sv
rtl/common/lmj_ecc_merge.sv
rtl/common/lmj_ram_sp.sv
rtl/common/lmj_ram_1r1w.sv
rtl/common/lmj_fifo_sram.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/common/lmj_hold_check.sv
