rtl/lmj_pkg.sv
rtl/dwt/lmj_lift.sv
dv/common/tb_random.sv
formal/lift/lmj_lift_formal.sv
formal/lift/tb.sv
