rtl/ctrl/lmj_ctrl_pkg.sv
rtl/ctrl/lmj_pkt_pkg.sv
rtl/ctrl/lmj_crc32.sv
rtl/ctrl/lmj_apb_regs.sv
rtl/ctrl/lmj_ctrl_records.sv
rtl/ctrl/lmj_ctrl_share.sv
rtl/ctrl/lmj_ctrl_weight_caps.sv
rtl/ctrl/lmj_ctrl_dispatch.sv
rtl/ctrl/lmj_control.sv
rtl/ctrl/lmj_rate_alloc_slope.sv
rtl/ctrl/lmj_rate_alloc.sv
rtl/ctrl/lmj_pkt_reports.sv
rtl/ctrl/lmj_pkt_reader.sv
rtl/ctrl/lmj_pkt_assembler.sv
rtl/ctrl/lmj_pkt_writer.sv
rtl/ctrl/lmj_packetizer.sv
