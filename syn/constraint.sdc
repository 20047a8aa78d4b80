# 533 MHz, one clock shared by the lookup and AXI ports; times in ps
# The flow reads the period for ABC from the clk_period line, so keep its name and literal value
set clk_period 1876
set input_max [expr {0.4 * $clk_period}]
set input_min 20
set output_max [expr {0.4 * $clk_period}]
set output_min 20

create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Only arl_top takes the raw reset, which its own synchronizer brings into the clock domain, so
# the port is not timed there. A unit gets the synchronized reset, which leaves a flop on this
# clock, so its recovery and removal checks stay timed against the port budgets.
if {[info exists ::env(DESIGN_NAME)]} {
  set constrained_top $::env(DESIGN_NAME)
} elseif {[info exists ::env(ARL_TOP)]} {
  set constrained_top $::env(ARL_TOP)
} else {
  set constrained_top arl_top
}
if {$constrained_top eq "arl_top"} {
  set_false_path -from [get_ports rst_n]
}
