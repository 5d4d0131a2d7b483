`verilator_config

// rst_ni also disables the assertions, which builds no logic
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// package constants serve every unit, so most are unused in any one of them
lint_off -rule UNUSEDPARAM -file "*/lmj_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/lmj_ram_pkg.sv"

// the shared package names a field abort, harmless in the generated model
lint_off -rule SYMRSVDWORD -file "*/lmj_pkg.sv"

// fifo counts are left open where a unit needs only the handshake
lint_off -rule PINCONNECTEMPTY -file "*" -match "*count_o*"

// the synchronized reset also disables the assertions, which builds no logic
lint_off -rule SYNCASYNCNET -file "*/lmj_rst_sync.sv" -match "*sync_q*"

// clients are whole structs, so a response field that steers a request field
// reads as a loop here; the synthesis tool's loop check finds none
lint_off -rule UNOPTFLAT -file "*/lmj_lpddr_port.sv"

// ram error marks are left open where a unit reports its errors at the ram read
lint_off -rule PINCONNECTEMPTY -file "*" -match "*error*_o*"
