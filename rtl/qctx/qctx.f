mbo_qctx.sv
