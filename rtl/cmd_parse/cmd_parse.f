mbo_cmd_parse_pkg.sv
mbo_cmd_parse_free_list.sv
mbo_cmd_parse_sweep.sv
mbo_cmd_parse_tags.sv
mbo_cmd_parse_queue.sv
mbo_cmd_parse_head.sv
mbo_cmd_parse_held.sv
mbo_cmd_parse_offer.sv
mbo_cmd_parse_dispatch.sv
mbo_cmd_parse.sv
