rtl/common/lmj_secded_pkg.sv
rtl/common/lmj_secded_enc.sv
rtl/common/lmj_secded_dec.sv
dv/common/tb_random.sv
formal/secded/lmj_secded_formal.sv
formal/secded/tb_secded_stim.sv
formal/secded/tb.sv
