rtl/lmj_pkg.sv
rtl/ctrl/lmj_crc32.sv
dv/common/tb_random.sv
formal/crc32/lmj_crc32_ref_pkg.sv
formal/crc32/lmj_crc32_chain.sv
formal/crc32/lmj_crc32_formal.sv
formal/crc32/tb.sv
