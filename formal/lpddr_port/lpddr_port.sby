[tasks]
r_ready_high free
reads_limit
writes_limit
r_routed free
r_payload free
ar_order free
aw_order free
w_burst free
b_one_client free
b_routed free
ar_hold free
aw_hold free
w_hold free

[options]
mode prove
w_burst: depth 8

[engines]
~w_burst: abc pdr
w_burst: smtbmc yices

[script]
read_slang -D FORMAL --top lmj_lpddr_port_formal lmj_pkg.sv lmj_fifo.sv lmj_rr_arbiter.sv lmj_lpddr_port.sv lmj_lpddr_port_formal.sv
prep -top lmj_lpddr_port_formal
# observation outputs are for the testbench, so cut them to keep each cone small
delete -port lmj_lpddr_port_formal/o:*
# one assertion per task with its helpers (W burst, AR and AW order), and the controller
# assumptions only where a count needs them
r_ready_high: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/r_ready_high %d
reads_limit: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/reads_limit %d
writes_limit: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/writes_limit %d
r_routed: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/r_routed %d
r_payload: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/r_payload %d
ar_order: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/ar_order* %d
aw_order: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/aw_order* %d
w_burst: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/w_burst* %d
b_one_client: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/b_one_client %d
b_routed: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/b_routed %d
ar_hold: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/ar_hold %d
aw_hold: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/aw_hold %d
w_hold: chformal -assert -remove lmj_lpddr_port_formal/t:$check lmj_lpddr_port_formal/w_hold %d
free: chformal -assume -remove lmj_lpddr_port_formal/writes_accepted lmj_lpddr_port_formal/reads_accepted

[files]
rtl/lmj_pkg.sv
rtl/common/lmj_fifo.sv
rtl/common/lmj_rr_arbiter.sv
rtl/cube/lmj_lpddr_port.sv
formal/lpddr_port/lmj_lpddr_port_formal.sv
