# Hold repair past the buffer limit

# Repair hold again with a larger buffer budget. The default cap of 20 % of the instances stops
# the repair in blocks with several thousand flop-to-flop pipeline bits, each of which needs a
# hold buffer at the fast corner.
puts "pnr: hold repair with a buffer budget of $::env(RB_HOLD_BUFFER_PERCENT) %"
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(RB_HOLD_BUFFER_PERCENT) -verbose

# Legalize the new buffers
detailed_placement
check_placement -verbose
