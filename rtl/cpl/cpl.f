mbo_cpl_cq.sv
mbo_cpl.sv
