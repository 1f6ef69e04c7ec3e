mbo_regs.sv
