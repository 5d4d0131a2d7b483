dv/common/tb_random.sv
dv/lpddr_port/tb_lpddr_pkg.sv
dv/lpddr_port/tb_lpddr_slave.sv
dv/lpddr_port/tb_lpddr_client.sv
dv/lpddr_port/tb.sv
