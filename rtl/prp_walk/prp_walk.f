mbo_prp_list.sv
mbo_prp_walk.sv
