[tasks]
order
entered
kinds
latency
drain

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lmj_ingest_replace_formal lmj_pkg.sv lmj_ingest_pkg.sv lmj_ingest_replace.sv lmj_ingest_replace_formal.sv
prep -top lmj_ingest_replace_formal
# observation outputs are for the testbench, so cut them to keep each cone small
delete -port lmj_ingest_replace_formal/o:*
order: chformal -assert -remove lmj_ingest_replace_formal/t:$check lmj_ingest_replace_formal/order* %d
entered: chformal -assert -remove lmj_ingest_replace_formal/t:$check lmj_ingest_replace_formal/entered* %d
kinds: chformal -assert -remove lmj_ingest_replace_formal/t:$check lmj_ingest_replace_formal/kinds* %d
latency: chformal -assert -remove lmj_ingest_replace_formal/t:$check lmj_ingest_replace_formal/latency %d
drain: chformal -assert -remove lmj_ingest_replace_formal/t:$check lmj_ingest_replace_formal/drain %d

[files]
rtl/lmj_pkg.sv
rtl/ingest/lmj_ingest_pkg.sv
rtl/ingest/lmj_ingest_replace.sv
formal/ingest_replace/lmj_ingest_replace_formal.sv
