# Maribo-NVMe constraints

set clk_name      clk
set clk_port_name clk
set clk_period    1739

# Clock
create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Setup budget
# Give the logic outside the block 30% of the period on every port until
# the SoC integration supplies real budgets.
set io_delay    [expr {0.3 * $clk_period}]
set data_inputs [delete_from_list [all_inputs] [get_ports $clk_port_name]]

set_input_delay  -max $io_delay -clock $clk_name $data_inputs
set_output_delay -max $io_delay -clock $clk_name [all_outputs]

# Hold budget
# A neighbour flop sits behind the same balanced clock tree, so its data
# leaves one insertion delay after the ideal edge that the port delays refer
# to. 100 ps is just under the least insertion delay at BC of the controller's
# clock tree (108 ps), the smallest tree of the units. An output takes no
# delay, because its own flop is behind a tree at least that deep, so the
# neighbour's input check covers the path.
set clk_insertion 100

set_input_delay  -min $clk_insertion -clock $clk_name $data_inputs
set_output_delay -min 0 -clock $clk_name [all_outputs]

# Drive every input from a small buffer
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Asynchronous reset
# Do not time rst_n from the port of a whole build, because it is asserted
# asynchronously and enters the clock domain only through the reset
# synchronizer. A unit gets its reset from that synchronizer, so there rst_n
# is timed like any other input.
if {[regexp {^mbo_nvme(_pf|_sriov)?$} $::env(DESIGN_NAME)]} {
  set_false_path -from [get_ports rst_n]
}

# Output load in fF
set_load 4 [all_outputs]
