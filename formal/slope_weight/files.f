rtl/lmj_pkg.sv
rtl/ctrl/lmj_rate_alloc_slope.sv
dv/common/tb_random.sv
formal/slope_weight/lmj_rate_alloc_slope_formal.sv
formal/slope_weight/tb.sv
