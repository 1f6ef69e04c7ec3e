mbo_intr.sv
