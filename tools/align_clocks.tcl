# Port clock on the built tree

# Have the port clock follow the clock tree, in each corner mode once those are set up. The
# design database keeps the setting for the later steps. The flow's variable for it is not
# read by laypnr when the stock flow calls it, so the hooks set it.
if {[info exists ::corner_modes]} {
  foreach mode $::corner_modes {
    set_mode $mode
    align_virtual_clocks -follow
  }
  set_mode [lindex $::corner_modes 0]
} else {
  align_virtual_clocks -follow
}
