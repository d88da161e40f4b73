# Predictor floorplan

# Space the four register files further apart on a larger die. With the shared halo of 2 um,
# two of them were placed 2.8 um apart with the pins of one facing the other, and the router
# left spacing faults and shorts on M4 in that channel. A halo of 4 or 6 um at 20 to 25 %
# utilization still left 241 to 510 faults on a netlist one change later, while 8 um at 20 %
# routes with none.
export MACRO_PLACE_HALO = 8 8
export CORE_UTILIZATION = 20
