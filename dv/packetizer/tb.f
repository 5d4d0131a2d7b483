dv/common/tb_random.sv
dv/common/tb_alloc.sv
rtl/ctrl/lmj_pkt_pkg.sv
rtl/ctrl/lmj_crc32.sv
rtl/ctrl/lmj_rate_alloc_slope.sv
rtl/ctrl/lmj_pkt_reports.sv
rtl/ctrl/lmj_pkt_reader.sv
rtl/ctrl/lmj_pkt_assembler.sv
rtl/ctrl/lmj_pkt_writer.sv
rtl/ctrl/lmj_packetizer.sv
dv/packetizer/tb_packetizer.sv
