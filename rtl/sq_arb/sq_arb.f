mbo_sq_arb_fn.sv
mbo_sq_arb_class.sv
mbo_sq_arb_claim.sv
mbo_sq_arb.sv
