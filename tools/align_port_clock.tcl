# PORT CLOCK LATENCY
# The virtual port clock takes the arrival of the unit's own clock at its
# registers, and follows it at every later step. The setting is kept in the
# database, so one call after the floorplan covers the whole flow.
align_virtual_clocks -follow
