`verilator_config

// the packet and register constants serve several modules, so each uses only some
lint_off -rule UNUSEDPARAM -file "*/lmj_pkt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lmj_ctrl_pkg.sv"
