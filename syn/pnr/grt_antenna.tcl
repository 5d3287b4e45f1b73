# Antenna margin after global route

# Repair the antennas again with a 30% margin on the ratios, because the detailed router's own
# antenna loop repeats pin access and routing for every round it needs, which takes far longer.
repair_antennas -iterations $::env(MAX_REPAIR_ANTENNAS_ITER_GRT) -ratio_margin 30
check_placement -verbose

source $::env(MRL_CORNER_SLACK)
