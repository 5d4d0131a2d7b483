rtl/lmj_pkg.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/lane/lmj_stream_arbiter.sv
dv/common/tb_random.sv
formal/stream_arbiter/lmj_stream_arbiter_formal.sv
formal/stream_arbiter/tb_stream_arbiter_stim.sv
formal/stream_arbiter/tb.sv
