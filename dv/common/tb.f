dv/common/tb_random.sv
dv/common/tb_fifo_check.sv
dv/common/tb_ram_check.sv
dv/common/tb_ecc_merge_check.sv
dv/common/tb_rst_sync_check.sv
dv/common/tb.sv
