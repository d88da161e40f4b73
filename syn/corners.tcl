# Corner modes for timing repair

# Time the slow and the fast corner in a mode each, so that the port clock can take each
# corner's own tree latency. In one mode for both corners it would span the fast tree's early
# and the slow tree's late arrival, and hold repair would pad every input for a skew of some
# 250 ps that no corner has.
foreach lib $::env(BC_LIB_FILES) {
  if {[lsearch -exact $::env(LIB_FILES) $lib] < 0} {
    read_liberty $lib
  }
}
set corner_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc -no_timestamp $corner_sdc
read_sdc -mode slow $corner_sdc
read_sdc -mode fast $corner_sdc
define_scene WC -mode slow -liberty $::env(WC_LIB_FILES)
define_scene BC -mode fast -liberty $::env(BC_LIB_FILES)
set ::corner_modes {slow fast}
foreach mode $::corner_modes {
  set_mode $mode
  set_propagated_clock [get_clocks core_clock]
}
set_mode slow

# Align the port clock of each mode to its tree
source $::env(PORT_CLOCK_TCL)
