mbo_wr_pkg.sv
mbo_wr_ctx.sv
mbo_wr_req.sv
mbo_wr_resp.sv
mbo_wr_align.sv
mbo_wr_drain.sv
mbo_wr_mover.sv
