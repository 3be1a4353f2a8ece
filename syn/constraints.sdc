# CLOCK
create_clock -name clk -period 2778 [get_ports clk]

# PORTS
# Every port is timed against clk, with a fifth of the period taken outside
# the block.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max 556 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 556 [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]
