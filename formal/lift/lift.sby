[tasks]
reconstruct

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --top lmj_lift_formal lmj_pkg.sv lmj_lift.sv lmj_lift_formal.sv
prep -top lmj_lift_formal

[files]
rtl/lmj_pkg.sv
rtl/dwt/lmj_lift.sv
formal/lift/lmj_lift_formal.sv
