# Timing constraints of csl_baseband on ASAP7, times in ps

set clk_name clk
set clk_port_name clk
set clk_period 2604

# Port budget
# The max delays give the logic outside 30% of the period on every input and
# output.
set io_max [expr {0.3 * $clk_period}]

# The min delays stand for the neighbouring unit's flop at each port, which
# sits on the same clock tree. Layout sets CSL_LAYOUT=1 and there we count them
# from the clock arrival at one of the unit's own flops, so that a unit laid out
# alone does not time an ideal launch against its propagated clock. The figure
# is the DFFHQNx1 clock-to-Q at BC (36 ps) less the clock skew at BC (18 ps),
# both from the routed csl_loop_lock. Outputs get the negated figure, so they
# never arrive before the inputs of the next unit assume.
set launch_clock_to_q 36
set launch_skew 18
set io_min [expr {$launch_clock_to_q - $launch_skew}]

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

set non_clock_inputs [all_inputs -no_clocks]

# Synthesis times no hold and reads the port delays from the clock edge, as
# does a unit without flops
set launch_reference {}
if {[info exists ::env(CSL_LAYOUT)] && $::env(CSL_LAYOUT) == 1} {
  # RAM macros are passed over, because the clock tree reaches their pins up
  # to 300 ps before the flops' (csl_ctx_store), and every input would then
  # need that much in hold buffers.
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      set launch_reference [list -reference_pin $pin]
      break
    }
  }
}
# The max delays count from the same clock arrival, so that the launching or
# capturing flop of a unit laid out alone sees the 30% port budget from its own
# clock edge, not from an ideal clock at the port.
set_input_delay -max $io_max -clock $clk_name {*}$launch_reference $non_clock_inputs
set_output_delay -max $io_max -clock $clk_name {*}$launch_reference [all_outputs]
set_input_delay -min $io_min -clock $clk_name {*}$launch_reference $non_clock_inputs
set_output_delay -min [expr {-$io_min}] -clock $clk_name {*}$launch_reference [all_outputs]

# Reset
# rst_n is asynchronous and the reset net has no buffers until placement, so
# we cut the recovery and removal checks at the asynchronous pins and time
# data pins only. Layout sets CSL_RESET_TREE_BUILT=1 once the reset tree is
# built, which brings the checks back.
if {![info exists ::env(CSL_RESET_TREE_BUILT)] || $::env(CSL_RESET_TREE_BUILT) != 1} {
  set_false_path -to [all_registers -async_pins]
}
