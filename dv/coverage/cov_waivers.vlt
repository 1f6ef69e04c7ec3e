// Cover point lint waivers

`verilator_config

// The checkers take whole payloads and read only the fields they cover
lint_off -rule UNUSEDSIGNAL -file "*/dv/coverage/*"

// The arguments of a covergroup sample function are repeated as members of its class
lint_off -rule VARHIDDEN -file "*/dv/coverage/*"
