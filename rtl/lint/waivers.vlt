`verilator_config

// Waivers for the shipped builds. Each entry names the rule, the file and the reason.

// Package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/common/mbo_pkg.sv"

// The synchronizer's last stage is the asynchronous reset of every flop downstream by design
lint_off -rule SYNCASYNCNET -file "*/common/mbo_rst_sync.sv"

