rtl/dwt/lmj_lift.sv
rtl/dwt/lmj_lift_scale.sv
rtl/dwt/lmj_dwt_spectral_pkg.sv
rtl/dwt/lmj_dwt_position.sv
rtl/dwt/lmj_dwt_spectral_front.sv
rtl/dwt/lmj_dwt_spectral_store.sv
rtl/dwt/lmj_dwt_spectral_lift.sv
rtl/dwt/lmj_dwt_spectral.sv
rtl/dwt/lmj_dwt_cross.sv
rtl/dwt/lmj_dwt_along_datapath.sv
rtl/dwt/lmj_dwt_along.sv
