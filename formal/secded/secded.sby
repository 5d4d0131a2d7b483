[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G DataWidth=64 --top lmj_secded_formal lmj_secded_pkg.sv lmj_secded_enc.sv lmj_secded_dec.sv lmj_secded_formal.sv
prep -top lmj_secded_formal
flatten
techmap
opt
extract_reduce -allow-off-chain
opt -full

[files]
rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
formal/secded/lmj_secded_formal.sv
