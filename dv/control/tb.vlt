`verilator_config

// the testbench forces the statistics counters close to all ones
lint_off -rule MULTIDRIVEN -file "*lmj_control.sv" -match "*stats_q*"
