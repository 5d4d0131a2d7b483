-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/dwt/lmj_lift.sv
rtl/dwt/lmj_lift_scale.sv
rtl/dwt/lmj_dwt_spectral_pkg.sv
rtl/dwt/lmj_dwt_position.sv
rtl/dwt/lmj_dwt_spectral_front.sv
rtl/dwt/lmj_dwt_spectral_store.sv
rtl/dwt/lmj_dwt_spectral_lift.sv
rtl/dwt/lmj_dwt_spectral.sv
rtl/dwt/lmj_dwt_cross.sv
dv/common/tb_random.sv
dv/dwt_spectral/tb_dwt_stage.sv
