`verilator_config
// the harness models drive their outputs from tasks and from their reset process
lint_off -rule MULTIDRIVEN -file "*dv/top/*"
// the package names a stripe field abort, which is also a C library function
lint_off -rule SYMRSVDWORD -file "*rtl/lmj_pkg.sv"
// the memory error tests flip stored bits of the flop arrays between edges
lint_off -rule MULTIDRIVEN -file "*lmj_ram_*.sv" -match "*storage_q*"
