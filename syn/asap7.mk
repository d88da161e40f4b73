# Settings shared by every layout in ASAP7

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners. The flow loads the slow one, and from clock tree synthesis on the
# steps time each corner in a mode of its own (corners.tcl), so CORNERS stays unset.
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Time the reset once placement has buffered it, then each corner in its own mode
export PRE_CTS_TCL = $(REPO_DIR)/syn/reset_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(REPO_DIR)/syn/corners.tcl

# The stock reports of each step time one scene and stop where there are two, so they are
# left out. The final timing reports both corners on its own.
export SKIP_REPORT_METRICS = 1

# Repair hold to 20 ps before routing, because detailed routing took up to 7 ps of hold slack
# from paths that the repair had left just met
export HOLD_SLACK_MARGIN = 20
