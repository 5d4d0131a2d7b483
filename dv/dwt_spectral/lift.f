-f rtl/common/common.f
rtl/dwt/lmj_lift.sv
rtl/dwt/lmj_lift_scale.sv
dv/common/tb_random.sv
dv/dwt_spectral/tb_lift.sv
