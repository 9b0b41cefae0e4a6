# Second hold pass after clock tree repair
# We repair hold again to 20 ps above zero with a larger buffer allowance.
# The routed parasitics took a few ps off the fast corner's reset removal,
# and a margin given to the flow's own repair ran into its buffer limit on
# blocks with many short input paths.
repair_timing -hold -hold_margin 20 -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose
