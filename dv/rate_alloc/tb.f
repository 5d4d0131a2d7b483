dv/common/tb_random.sv
dv/common/tb_alloc.sv
rtl/ctrl/lmj_rate_alloc_slope.sv
rtl/ctrl/lmj_rate_alloc.sv
dv/rate_alloc/tb_rate_alloc.sv
