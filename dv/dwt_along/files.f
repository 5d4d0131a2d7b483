-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/dwt/lmj_lift.sv
rtl/dwt/lmj_lift_scale.sv
rtl/dwt/lmj_dwt_along_datapath.sv
rtl/dwt/lmj_dwt_along.sv
dv/common/tb_random.sv
dv/dwt_along/tb_dwt_along.sv
