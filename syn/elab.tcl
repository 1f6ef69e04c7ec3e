# Elaboration check of one build
yosys -import

set build $::env(MBO_BUILD)
set root $::env(MBO_ROOT)
set top mbo_nvme_$build

# Read the design with the macro simulation models standing in for the SRAMs
read_slang -F $root/rtl/top/$top.f -F $root/rtl/common/asap7/asap7_models.f --top $top
hierarchy -check -top $top
proc
flatten
opt_clean

# Fail on any latch
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Fail on combinational loops, undriven and multiply driven nets
check -assert
stat -top $top
