mbo_cpl.sv
