[tasks]
cap3 caps
cap2 caps
cap1 caps
cap0 caps
latency
clear
hold

[options]
mode prove
caps: depth 2

[engines]
caps: smtbmc yices
~caps: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top lmj_ctrl_weight_caps_formal lmj_pkg.sv lmj_weight_caps_ref_pkg.sv lmj_ctrl_weight_caps.sv lmj_ctrl_weight_caps_formal.sv
prep -top lmj_ctrl_weight_caps_formal
delete -port lmj_ctrl_weight_caps_formal/o:*
cap3: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/cap3 lmj_ctrl_weight_caps_formal/helper* %u %d
cap2: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/cap2 lmj_ctrl_weight_caps_formal/helper* %u %d
cap1: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/cap1 lmj_ctrl_weight_caps_formal/helper* %u %d
cap0: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/cap0 lmj_ctrl_weight_caps_formal/helper* %u %d
latency: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/latency* %d
clear: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/clear %d
hold: chformal -assert -remove lmj_ctrl_weight_caps_formal/t:$check lmj_ctrl_weight_caps_formal/hold %d

[files]
rtl/lmj_pkg.sv
formal/weight_caps/lmj_weight_caps_ref_pkg.sv
rtl/ctrl/lmj_ctrl_weight_caps.sv
formal/weight_caps/lmj_ctrl_weight_caps_formal.sv
