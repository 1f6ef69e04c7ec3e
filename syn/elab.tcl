# Elaboration check of one build

set build $::env(MBO_BUILD)
set root $::env(MBO_ROOT)
set top mbo_nvme_$build

# Read the design with the macro simulation models standing in for the SRAMs
yosys read_slang -F $root/rtl/top/$top.f -F $root/rtl/common/asap7/asap7_models.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# Fail on any latch
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on combinational loops, undriven and multiply driven nets
yosys check -assert
yosys stat -top $top
