[tasks]
order
tail
range
shift

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS --top lmj_rate_alloc_slope_formal lmj_pkg.sv lmj_rate_alloc_slope.sv lmj_rate_alloc_slope_formal.sv
prep -top lmj_rate_alloc_slope_formal
delete -port lmj_rate_alloc_slope_formal/o:*
order: chformal -assert -remove lmj_rate_alloc_slope_formal/t:$check lmj_rate_alloc_slope_formal/order %d
tail: chformal -assert -remove lmj_rate_alloc_slope_formal/t:$check lmj_rate_alloc_slope_formal/tail %d
range: chformal -assert -remove lmj_rate_alloc_slope_formal/t:$check lmj_rate_alloc_slope_formal/range* %d
shift: chformal -assert -remove lmj_rate_alloc_slope_formal/t:$check lmj_rate_alloc_slope_formal/shift %d
~shift: chformal -assume -remove lmj_rate_alloc_slope_formal/record_weight

[files]
rtl/lmj_pkg.sv
rtl/ctrl/lmj_rate_alloc_slope.sv
formal/slope_weight/lmj_rate_alloc_slope_formal.sv
