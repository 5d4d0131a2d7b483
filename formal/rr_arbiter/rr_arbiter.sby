[tasks]
count4
count3
count5

[options]
mode prove

[engines]
abc pdr

[script]
count4: read_slang -D FORMAL -G Count=4 --top lmj_rr_arbiter_formal lmj_rr_arbiter.sv lmj_rr_arbiter_formal.sv
count3: read_slang -D FORMAL -G Count=3 --top lmj_rr_arbiter_formal lmj_rr_arbiter.sv lmj_rr_arbiter_formal.sv
count5: read_slang -D FORMAL -G Count=5 --top lmj_rr_arbiter_formal lmj_rr_arbiter.sv lmj_rr_arbiter_formal.sv
prep -top lmj_rr_arbiter_formal

[files]
rtl/common/lmj_rr_arbiter.sv
formal/rr_arbiter/lmj_rr_arbiter_formal.sv
