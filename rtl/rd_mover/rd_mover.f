mbo_rd_mover_pkg.sv
mbo_rd_mover_req.sv
mbo_rd_mover_ar.sv
mbo_rd_mover_slot.sv
mbo_rd_mover_drain.sv
mbo_rd_mover_out.sv
mbo_rd_mover.sv
