rtl/cube/lmj_cube_writer_pkg.sv
rtl/cube/lmj_cube_writer_row.sv
rtl/cube/lmj_cube_writer_gather.sv
rtl/cube/lmj_cube_writer.sv
