dv/common/tb_random.sv
rtl/ctrl/lmj_crc32.sv
dv/crc32/tb_crc32.sv
