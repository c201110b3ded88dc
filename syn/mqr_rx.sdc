# times are in picoseconds, the unit of the ASAP7 cell libraries
set clock_period 3255

# interface budget: the logic outside the block takes up to 30% of the
# period at every port, and at least nothing
set port_delay_max [expr {0.3 * $clock_period}]
set port_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# data and control ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_delay_max -clock clk $data_inputs
set_input_delay -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]
