rtl/lmj_pkg.sv
rtl/common/lmj_rr_arbiter.sv
rtl/common/lmj_ecc_merge.sv
dv/common/tb_random.sv
formal/ecc_merge/lmj_ecc_merge_formal.sv
formal/ecc_merge/tb_ecc_merge_stim.sv
formal/ecc_merge/tb.sv
