rtl/ctrl/lmj_ctrl_pkg.sv
rtl/ctrl/lmj_pkt_pkg.sv
rtl/cube/lmj_cube_writer_pkg.sv
rtl/ctrl/lmj_apb_regs.sv
dv/regs/tb_regs.sv
