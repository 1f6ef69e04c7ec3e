mbo_ctrl_pkg.sv
mbo_ctrl_engine.sv
mbo_ctrl_fn.sv
mbo_ctrl_fwc.sv
mbo_ctrl.sv
