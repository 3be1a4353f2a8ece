# HOLD REPAIR
# On units with wide input buses, such as the data array's write queue, hold
# repair can need more buffers than the flow's default share allows, so it runs
# again here with a larger share before the placement is legalized.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 60
detailed_placement
check_placement -verbose
