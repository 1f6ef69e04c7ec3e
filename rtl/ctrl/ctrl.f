mbo_ctrl.sv
