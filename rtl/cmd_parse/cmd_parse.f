mbo_cmd_parse_pkg.sv
mbo_cmd_parse_free_list.sv
mbo_cmd_parse_tags.sv
mbo_cmd_parse_dispatch.sv
mbo_cmd_parse.sv
