`verilator_config

// the testbench flips stored bits of the flop arrays between edges
lint_off -rule MULTIDRIVEN -file "*lmj_ram_*.sv" -match "*storage_q*"
