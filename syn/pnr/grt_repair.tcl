# Hold and antenna margins after global route

# Repair hold again to a wider margin, with room for the buffers it needs
# The SRAM macros' hold time rises steeply as the data slew falls, and the global route estimate
# gives longer wires and slower slews than the extracted routing, so a macro pin repaired to the
# flow's margin misses hold after routing (by 0.122 ns in the first layout of mrl_fe). The flow's
# own repair stops at a fifth of the cell count in buffers, which units with wide macro and port
# interfaces exceed, so this call allows more. It keeps the setup margin of the flow's repair.
global_route -start_incremental
repair_timing -hold -hold_margin $::env(MRL_ROUTE_HOLD_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) -max_buffer_percent 60 -match_cell_footprint -verbose

# Repair what is left to zero slack, with no margin on either side
# The stamp windows of the time-transfer core are narrower than the hold and setup margins together,
# and the call above leaves an endpoint alone when it cannot reach both margins.
repair_timing -hold -hold_margin 0 -setup_margin 0 -max_buffer_percent 60 -match_cell_footprint \
  -verbose
detailed_placement
check_placement -verbose
global_route -end_incremental
estimate_parasitics -global_routing

# Repair the antennas again with a 30% margin on the ratios
# The detailed router's own antenna loop repeats pin access and routing for every round it needs,
# which takes far longer.
repair_antennas -iterations $::env(MAX_REPAIR_ANTENNAS_ITER_GRT) -ratio_margin 30
check_placement -verbose

source $::env(MRL_CORNER_SLACK)
