`verilator_config

// the coder packages serve several units, so any one leaves constants unused
lint_off -rule UNUSEDPARAM -file "*/lmj_ac_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lmj_tables_pkg.sv"
