[tasks]
count3
count6

[options]
mode prove

[engines]
abc pdr

[script]
count3: read_slang -D FORMAL -G Count=3 --top lmj_ecc_merge_formal lmj_pkg.sv lmj_rr_arbiter.sv lmj_ecc_merge.sv lmj_ecc_merge_formal.sv
count6: read_slang -D FORMAL -G Count=6 --top lmj_ecc_merge_formal lmj_pkg.sv lmj_rr_arbiter.sv lmj_ecc_merge.sv lmj_ecc_merge_formal.sv
prep -top lmj_ecc_merge_formal

[files]
rtl/lmj_pkg.sv
rtl/common/lmj_rr_arbiter.sv
rtl/common/lmj_ecc_merge.sv
formal/ecc_merge/lmj_ecc_merge_formal.sv
