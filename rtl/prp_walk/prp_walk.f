mbo_prp_walk.sv
