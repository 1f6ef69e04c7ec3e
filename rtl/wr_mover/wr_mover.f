mbo_wr_mover.sv
