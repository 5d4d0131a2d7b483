dv/common/tb_random.sv
rtl/ctrl/lmj_ctrl_pkg.sv
rtl/ctrl/lmj_ctrl_share.sv
rtl/ctrl/lmj_ctrl_weight_caps.sv
rtl/ctrl/lmj_apb_regs.sv
rtl/ctrl/lmj_ctrl_records.sv
rtl/ctrl/lmj_ctrl_dispatch.sv
rtl/ctrl/lmj_control.sv
dv/control/tb_control.sv
