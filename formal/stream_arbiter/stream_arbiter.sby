[tasks]
aw_order
w_after_aw
w_burst
b_routed
b_payload
aw_hold
w_burst_order2 w_burst order2

[options]
mode prove

[engines]
abc pdr

[script]
~order2: read_slang -D FORMAL --top lmj_stream_arbiter_formal lmj_pkg.sv lmj_fifo.sv lmj_rr_arbiter.sv lmj_stream_arbiter.sv lmj_stream_arbiter_formal.sv
order2: read_slang -D FORMAL -G OrderDepth=2 --top lmj_stream_arbiter_formal lmj_pkg.sv lmj_fifo.sv lmj_rr_arbiter.sv lmj_stream_arbiter.sv lmj_stream_arbiter_formal.sv
prep -top lmj_stream_arbiter_formal
# observation outputs are for the testbench, so cut them to keep each cone small
delete -port lmj_stream_arbiter_formal/o:*
aw_order: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/aw_order* %d
w_after_aw: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/w_after_aw %d
w_burst: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/w_burst* %d
b_routed: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/b_routed %d
b_payload: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/b_payload %d
aw_hold: chformal -assert -remove lmj_stream_arbiter_formal/t:$check lmj_stream_arbiter_formal/aw_hold %d

[files]
rtl/lmj_pkg.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/lane/lmj_stream_arbiter.sv
formal/stream_arbiter/lmj_stream_arbiter_formal.sv
