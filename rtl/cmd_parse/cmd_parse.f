mbo_cmd_parse.sv
