# Hold repair past the flow's buffer limit

# Repair hold again with the block's own limit
puts "hold: repair with a buffer limit of $::env(PNR_HOLD_LIMIT)% of the instances"
repair_timing -hold -setup_margin 0 -hold_margin 0 \
  -max_buffer_percent $::env(PNR_HOLD_LIMIT) -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
