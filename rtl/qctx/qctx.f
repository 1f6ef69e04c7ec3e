mbo_qctx_pkg.sv
mbo_qctx_bypass.sv
mbo_qctx_sq_flight.sv
mbo_qctx_sq.sv
mbo_qctx_cq.sv
mbo_qctx.sv
