rtl/cube/lmj_cube_loader_unpack.sv
rtl/cube/lmj_cube_loader_sweep.sv
rtl/cube/lmj_cube_loader.sv
