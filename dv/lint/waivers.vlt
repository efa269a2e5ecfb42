`verilator_config
// Lint waivers, each with its reason
// Package constants serve every unit and both builds, so each unit leaves some unused
lint_off -rule UNUSEDPARAM -file "*dsg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dsg_code_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dsg_srv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dsg_srv_table_pkg.sv"
// Every unit takes the whole active set and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'set'*"
// Assertions disable on the asynchronous resets, which lint reads as a synchronous use
lint_off -rule SYNCASYNCNET
// Every front-end loop takes the whole loop control and reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'loop_ctl'*"
// The decoder is the same in both builds, so it takes the configuration only for the common port list
lint_off -rule UNUSEDPARAM -file "*dsg_ldpc.sv" -match "*'CFG'*"
// Every servo stage takes the whole wedge format and reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*dsg_srv_*.sv" -match "*'fmt'*"
