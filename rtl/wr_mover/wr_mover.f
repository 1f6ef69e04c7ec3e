mbo_wr_align.sv
mbo_wr_drain.sv
mbo_wr_mover.sv
