rtl/lmj_pkg.sv
dv/top/standin/tb_standin_master.sv
dv/top/standin/tb_standin_engine.sv
