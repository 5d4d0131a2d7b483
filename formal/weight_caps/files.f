rtl/lmj_pkg.sv
formal/weight_caps/lmj_weight_caps_ref_pkg.sv
rtl/ctrl/lmj_ctrl_weight_caps.sv
dv/common/tb_random.sv
formal/weight_caps/lmj_ctrl_weight_caps_formal.sv
formal/weight_caps/tb.sv
