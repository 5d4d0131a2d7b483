dv/top/tb_top_pkg.sv
dv/top/tb_sensor.sv
dv/top/tb_apb.sv
dv/top/tb_axi_mem.sv
dv/top/tb_abort_monitor.sv
dv/top/tb.sv
