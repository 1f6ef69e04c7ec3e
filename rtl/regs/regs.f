mbo_regs_pkg.sv
mbo_regs_db.sv
mbo_regs_doorbell.sv
mbo_regs_file.sv
mbo_regs_window.sv
mbo_regs.sv
