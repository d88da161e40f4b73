# Routed layout timing at both corners, in laypnr

set results $::env(PNR_RESULTS)
set stage $::env(PNR_STAGE)

# Read every library once; the macros' serve both corners
foreach lib [lsort -unique [concat $::env(PNR_SLOW_LIBS) $::env(PNR_FAST_LIBS)]] {
  read_liberty $lib
}

# Time each corner in a mode of its own. The port clock stands for the registers of the
# neighbours on the same tree, so at each corner it takes that corner's tree latency. One mode
# for both corners would give it the fast tree's early and the slow tree's late arrival.
read_db $results/$stage.odb
read_sdc -mode slow $results/$stage.sdc
read_sdc -mode fast $results/$stage.sdc
source $::env(PNR_PLATFORM)/setRC.tcl
set extracted [file exists $results/$stage.spef]
if {$extracted} {
  read_spef -name routed $results/$stage.spef
  define_scene WC -mode slow -liberty $::env(PNR_SLOW_LIBS) -spef routed
  define_scene BC -mode fast -liberty $::env(PNR_FAST_LIBS) -spef routed
  puts "pnr: parasitics extracted from $stage"
} else {
  define_scene WC -mode slow -liberty $::env(PNR_SLOW_LIBS)
  define_scene BC -mode fast -liberty $::env(PNR_FAST_LIBS)
  estimate_parasitics -placement
  puts "pnr: parasitics estimated from the placement of $stage"
}

# Give the port clock the latency of the built tree, as the constraints describe it
foreach mode {slow fast} {
  set_mode $mode
  set_propagated_clock [get_clocks core_clock]
  align_virtual_clocks -follow
}
puts "pnr: port clock aligned to the clock tree of each corner"

# Report the worst setup and hold slack and the total negative slack per corner
foreach corner {WC BC} {
  foreach {side delay} {setup max hold min} {
    set worst ""
    set total 0.0
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 100000 \
                    -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path slack]
      set total [expr {$total + $slack}]
    }
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
      set slack [get_property $path slack]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
      set levels 0
      foreach point [get_property $path points] {
        set pin [get_property $point pin]
        if {![$pin is_top_level_port] && [$pin is_driver]} {
          incr levels
        }
      }
      puts "pnr: corner $corner $side path from [get_full_name [get_property $path startpoint]] to [get_full_name [get_property $path endpoint]], slack $slack ps, $levels cell outputs"
    }
    puts [format "pnr: corner %s %s worst slack %s ps, total negative slack %.1f ps" $corner $side $worst $total]
  }
}

# Count ports without a delay and endpoints without a check
sta::redirect_string_begin
check_setup -verbose -no_input_delay -unconstrained_endpoints
set setup_text [sta::redirect_string_end]
set missing_inputs 0
set open_ends 0
regexp {There (?:are|is) (\d+) input ports? missing set_input_delay} $setup_text -> missing_inputs
regexp {There (?:are|is) (\d+) unconstrained endpoints?} $setup_text -> open_ends
puts "pnr: inputs without a delay $missing_inputs, unconstrained endpoints $open_ends"
foreach line [lrange [split $setup_text "\n"] 0 20] {
  if {[string trim $line] ne ""} {
    puts "pnr: setup check: [string trim $line]"
  }
}

# Count wiring faults, cells and macros
puts "pnr: wiring faults [check_wiring]"
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![string match TAPCELL* [$master getName]]} {
    incr cells
  }
}
puts "pnr: cells $cells (fill and tap cells left out), macros $macros"
