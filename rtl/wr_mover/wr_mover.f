mbo_wr_align.sv
mbo_wr_mover.sv
