# RESET TIMING
# Placement's repair has buffered the reset net by now, so from clock tree
# synthesis on it takes the same budget as the data inputs.
set_input_delay -clock clk_ports -max 556 [get_ports rst]
set_input_delay -clock clk_ports -min 50 [get_ports rst]
