// Search build coverage

`verilator_config

// Count the RTL only
coverage_off -file "*/dv/*"
