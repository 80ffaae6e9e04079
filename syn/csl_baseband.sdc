# Timing constraints of csl_baseband on ASAP7, times in ps

set clk_name clk
set clk_port_name clk
set clk_period 2604

# Port budget
# The max delays give the logic outside 30% of the period on every input and
# output.
set io_max [expr {0.3 * $clk_period}]

# The min delays stand for the neighbouring unit's flop at each port, so that a
# unit laid out alone does not time an ideal launch against its own propagated
# clock and miss hold. We take the least clock insertion delay and the
# DFFHQNx1 clock-to-Q at BC in the routed csl_loop_lock, and negate the sum at
# the outputs so that they never arrive before the inputs assume.
set launch_insertion 63
set launch_clock_to_q 36
set io_min [expr {$launch_insertion + $launch_clock_to_q}]

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock $clk_name $non_clock_inputs
set_input_delay -min $io_min -clock $clk_name $non_clock_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock $clk_name [all_outputs]

# Reset
# rst_n is asynchronous and the reset net has no buffers until placement, so
# we cut the recovery and removal checks at the asynchronous pins and time
# data pins only. Layout sets CSL_RESET_TREE_BUILT=1 once the reset tree is
# built, which brings the checks back.
if {![info exists ::env(CSL_RESET_TREE_BUILT)] || $::env(CSL_RESET_TREE_BUILT) != 1} {
  set_false_path -to [all_registers -async_pins]
}
