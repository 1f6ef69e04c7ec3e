mbo_prp_walk_pkg.sv
mbo_prp_list_issue.sv
mbo_prp_list_read.sv
mbo_prp_list.sv
mbo_prp_walk_queue.sv
mbo_prp_walk_sweep.sv
mbo_prp_walk.sv
