mbo_regs_db.sv
mbo_regs.sv
