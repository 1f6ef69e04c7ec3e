// Cover point lint waivers

`verilator_config

// The checkers take whole payloads and read only the fields they cover
lint_off -rule UNUSEDSIGNAL -file "*/dv/coverage/*"

// The arguments of a covergroup sample function are repeated as members of its class
lint_off -rule VARHIDDEN -file "*/dv/coverage/*"

// Count the RTL and the cover points only
// Line coverage of the testbench classes and checkers would nearly double the compiled model.
coverage_off -file "*/dv/env/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/model/*"
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/sva/*"
