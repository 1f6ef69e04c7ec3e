// Top-level tests

// Helper classes share the file of the class that uses them, and constructors take arguments
// named after the members they set. Lint does not follow writes to members through handles.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off VARHIDDEN */
/* verilator lint_off UNDRIVEN */
`include "mbo_ref_model.svh"
`include "mbo_scoreboard.svh"
`include "mbo_host_driver.svh"
`include "mbo_arb_model.svh"
`include "mbo_intr_model.svh"
`include "mbo_tests.svh"
`include "mbo_tests_more.svh"
`include "mbo_tests_list.svh"
`include "mbo_tests_ctrl.svh"
`include "mbo_tests_msix.svh"
`include "mbo_tests_reset.svh"
`include "mbo_tests_knobs.svh"
`include "mbo_tests_cover.svh"
`include "mbo_tests_load.svh"
`include "mbo_tests_repair_b.svh"
`include "mbo_tests_repair_a.svh"
`include "mbo_tests_hold.svh"
`include "mbo_tests_held_list.svh"
`include "mbo_tests_class.svh"
`include "mbo_tests_stop.svh"
`include "mbo_tests_parse_held.svh"
`include "mbo_tests_fetch_held.svh"
`include "mbo_tests_datarec.svh"
`include "mbo_tests_late_write.svh"
`include "mbo_tests_fetch32.svh"
`include "mbo_tests_admin_wait.svh"
`include "mbo_tests_write_port.svh"
`include "mbo_tests_evict.svh"
/* verilator lint_on UNDRIVEN */
/* verilator lint_on VARHIDDEN */
/* verilator lint_on DECLFILENAME */
