mbo_sq_fetch.sv
