mbo_host_port.sv
