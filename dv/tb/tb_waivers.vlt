// Testbench lint waivers

`verilator_config

// The lint target checks the RTL and its bound checkers with their own waivers, so their
// warnings are not repeated in the testbench build.
lint_off -file "*/rtl/*"
lint_off -file "*/dv/sva/*"

// Small helper classes sit in the file of the class that owns them
lint_off -rule DECLFILENAME -file "*/dv/env/*.svh"

// Constructors take arguments named after the members they set
lint_off -rule VARHIDDEN -file "*/dv/env/*.svh"

// The models reach the bundle through a virtual interface, which lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb/mbo_tb_if.sv"
lint_off -rule UNDRIVEN -file "*/dv/tb/mbo_tb_if.sv"

// The environment is a library for tests that are not in every build, and packed payloads are
// read one field at a time, so unused members and bits are expected
lint_off -rule UNUSEDSIGNAL -file "*/dv/env/*"
lint_off -rule UNUSEDPARAM -file "*/dv/env/*"
