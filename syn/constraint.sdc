# 533 MHz, one clock shared by the lookup and AXI ports; times in ps
# The flow reads the period for ABC from the clk_period line, so keep its name and literal value
set clk_period 1876
set input_max [expr {0.4 * $clk_period}]
set input_min 20
set output_max [expr {0.4 * $clk_period}]
set output_min 20

create_clock -name clk -period $clk_period [get_ports clk]

# The reset is synchronized inside the block and not timed as data
set_false_path -from [get_ports rst_n]

set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
