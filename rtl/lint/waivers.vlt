`verilator_config

// Waivers for the shipped builds. Each entry names the rule, the file and the reason.

// Package constants serve both builds and the testbench, so each build leaves some unused
lint_off -rule UNUSEDPARAM -file "*/common/mbo_pkg.sv"

// The synchronizer's last stage is the asynchronous reset of every flop downstream by design
lint_off -rule SYNCASYNCNET -file "*/common/mbo_rst_sync.sv"

// The queue context store's drop pulse is left open at the top level until the error merge
// counts it, and the top level keeps no comments on its port list
lint_off -rule PINCONNECTEMPTY -file "*/top/mbo_nvme.sv" -match "*qctx_err_drop*"
