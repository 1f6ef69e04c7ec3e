`verilator_config

// Waivers for the shipped builds. Each entry names the rule, the file and the reason.
