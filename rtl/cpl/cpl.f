mbo_cpl_pkg.sv
mbo_cpl_close.sv
mbo_cpl_head.sv
mbo_cpl_derr.sv
mbo_cpl_retire.sv
mbo_cpl_cq_list.sv
mbo_cpl_cq_pick.sv
mbo_cpl_cq_ids.sv
mbo_cpl_cq.sv
mbo_cpl.sv
