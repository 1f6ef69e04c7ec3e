mbo_sq_arb_fn.sv
mbo_sq_arb.sv
