`verilator_config

// Waivers for the shipped builds. Each entry names the rule, the file and the reason.

// Package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/common/mbo_pkg.sv"

// The synchronizer's last stage is the asynchronous reset of every flop downstream by design
lint_off -rule SYNCASYNCNET -file "*/common/mbo_rst_sync.sv"


// The PF build has no outstanding limit, so the arbiter ignores whether an entry took a tag
lint_off -rule UNUSEDSIGNAL -file "*/sq_arb/mbo_sq_arb.sv" -match "*parse_arb_entry_done*"
