mbo_sq_arb.sv
