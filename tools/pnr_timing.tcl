# Routed layout timing at both corners, in laypnr

set results $::env(PNR_RESULTS)
set stage $::env(PNR_STAGE)

# Read each corner's cells and the macros
define_corners WC BC
foreach lib $::env(PNR_SLOW_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(PNR_FAST_LIBS) {
  read_liberty -corner BC $lib
}

# Load the routed design with its extracted wires
read_db $results/$stage.odb
read_sdc $results/$stage.sdc
set_propagated_clock [get_clocks core_clock]
source $::env(PNR_PLATFORM)/setRC.tcl
if {[file exists $results/$stage.spef]} {
  read_spef $results/$stage.spef
  puts "pnr: parasitics extracted from $stage"
} else {
  estimate_parasitics -placement
  puts "pnr: parasitics estimated from the placement of $stage"
}

# Give the port clock the latency of the built tree, as the constraints describe it
align_virtual_clocks -follow
puts "pnr: port clock aligned to the clock tree"

# Report the worst setup and hold slack and the total negative slack per corner
foreach corner {WC BC} {
  foreach {side delay} {setup max hold min} {
    set worst ""
    set total 0.0
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 100000 \
                    -endpoint_path_count 1 -slack_max 0] {
      set slack [get_property $path slack]
      set total [expr {$total + $slack}]
    }
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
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
