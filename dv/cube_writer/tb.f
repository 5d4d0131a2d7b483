rtl/cube/lmj_lpddr_port.sv
dv/common/tb_random.sv
dv/cube_writer/tb_cube_writer.sv
