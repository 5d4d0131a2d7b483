rtl/cube/lmj_lpddr_port.sv
rtl/cube/lmj_cube_writer_pkg.sv
rtl/cube/lmj_cube_writer_row.sv
rtl/cube/lmj_cube_writer_gather.sv
rtl/cube/lmj_cube_writer.sv
rtl/cube/lmj_cube_loader_unpack.sv
rtl/cube/lmj_cube_loader_sweep.sv
rtl/cube/lmj_cube_loader.sv
