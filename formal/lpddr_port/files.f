rtl/lmj_pkg.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/common/lmj_hold_check.sv
rtl/cube/lmj_lpddr_port.sv
dv/common/tb_random.sv
formal/lpddr_port/lmj_lpddr_port_formal.sv
formal/lpddr_port/tb_lpddr_port_stim.sv
formal/lpddr_port/tb.sv
