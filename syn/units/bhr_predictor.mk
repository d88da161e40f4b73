# Predictor floorplan

# Space the four register files further apart on a larger die. With the shared halo of 2 um,
# two of them were placed 2.8 um apart with the pins of one facing the other, and the router
# left 248 spacing faults and shorts on M4 in that channel.
export MACRO_PLACE_HALO = 4 4
export CORE_UTILIZATION = 25

