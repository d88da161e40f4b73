# Router blockage over RAM macro pins

# Block M5 over the signal pins of each RAM macro and 0.1 um around them, so the router
# reaches these M4 pins in plane from the channel. A register file's M4 supply pins lie 24 nm
# from its signal pins, so the M4 pad of a via dropped onto a signal pin breaks spacing to them,
# and whether the router drops one depends on where the macro lands against the M5 tracks.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set margin [ord::microns_to_dbu 0.1]
foreach inst [$block getInsts] {
  if {![string match fake* [[$inst getMaster] getName]]} {
    continue
  }
  set pins {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {POWER GROUND}} {
      lappend pins [$iterm getBBox]
    }
  }
  set first [lindex $pins 0]
  lassign [list [$first xMin] [$first yMin] [$first xMax] [$first yMax]] x0 y0 x1 y1
  foreach box $pins {
    set x0 [expr {min($x0, [$box xMin])}]
    set y0 [expr {min($y0, [$box yMin])}]
    set x1 [expr {max($x1, [$box xMax])}]
    set y1 [expr {max($y1, [$box yMax])}]
  }
  odb::dbObstruction_create $block $m5 [expr {$x0 - $margin}] [expr {$y0 - $margin}] \
    [expr {$x1 + $margin}] [expr {$y1 + $margin}]
}
