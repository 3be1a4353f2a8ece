# CLOCK
# 360 MHz, in the picoseconds of the ASAP7 libraries
create_clock -name clk -period 2778 [get_ports clk]

# PORT CLOCK
# Port delays are given against a virtual clock of the same period, which stands
# for the registers of the units around this one. Those hang on the same clock
# tree, so after clock tree synthesis the layout gives this clock the tree's own
# latency. Timed against the clock pin instead, an input launched at the ideal
# edge reaches registers that see the clock up to 400 ps later, and hold repair
# has to pad every input bit by that much.
create_clock -name clk_ports -period 2778

# INPUTS
# Every data input is given a fifth of the period outside the block at most
# and 50 ps at least.
# The reset input is left out here. It reaches every register through one
# unbuffered net until placement's repair builds its buffer tree, and timed
# before then it would hide every real path. The layout adds its delays
# before clock tree synthesis (reset_timing.tcl).
set data_inputs [lsearch -all -inline -not -exact [all_inputs -no_clocks] [get_ports rst]]
set_input_delay -clock clk_ports -max 556 $data_inputs
set_input_delay -clock clk_ports -min 50 $data_inputs

# OUTPUTS
set_output_delay -clock clk_ports -max 556 [all_outputs]
set_output_delay -clock clk_ports -min 0 [all_outputs]
