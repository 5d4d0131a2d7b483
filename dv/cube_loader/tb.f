dv/common/tb_random.sv
dv/cube_loader/tb_cube_loader.sv
