rtl/common/lmj_rr_arbiter.sv
dv/common/tb_random.sv
formal/rr_arbiter/lmj_rr_arbiter_formal.sv
formal/rr_arbiter/tb_rr_arbiter_stim.sv
formal/rr_arbiter/tb.sv
