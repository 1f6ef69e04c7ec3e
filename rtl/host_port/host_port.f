mbo_host_port_pkg.sv
mbo_host_port_ids.sv
mbo_host_port_grant.sv
mbo_host_port_addr.sv
mbo_host_port_rd.sv
mbo_host_port_wr.sv
mbo_host_port.sv
