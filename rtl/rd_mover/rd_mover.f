mbo_rd_mover.sv
