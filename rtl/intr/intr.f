mbo_intr_pkg.sv
mbo_intr_scan.sv
mbo_intr_msg.sv
mbo_intr_coalesce.sv
mbo_intr.sv
