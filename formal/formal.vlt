`verilator_config

// a depth of 2**n - 1 makes the occupancy bound constant, and the proofs use such depths on purpose
lint_off -rule CMPCONST -file "*/lmj_fifo.sv" -match "*FullCount*"
lint_off -rule CMPCONST -file "*/lmj_fifo_formal.sv" -match "*FullCount*"

// the proofs start from the initial value of their first-step marker, which never reaches silicon
lint_off -rule PROCASSINIT -file "*_formal.sv" -match "*first_q*"
