# Unit port budgets from the slice constraints

# Time the synthesized slice, whose units are kept as modules, against the slice constraints
foreach lib $::env(BUDGET_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BUDGET_NETLIST)
link_design bhr_l2_slice
source $::env(BUDGET_SDC)
set period $clock_period

# Time the whole slice before reading figures off its pins
report_worst_slack -max
report_tns

# Units laid out on their own, by instance
set units {
  bhr_frontend u_cache.u_frontend
  bhr_wcb u_cache.u_wcb
  bhr_pipe u_cache.u_pipe
  bhr_mshr_file u_cache.u_mshr_file
  bhr_ptable u_ptable
  bhr_snoop u_snoop
  bhr_ring_stop u_ring_stop
  bhr_home_agent u_home_agent
  bhr_regs u_regs
  bhr_predictor g_predictor.u_predictor
}

# The clock and reset ports take the shared unit constraints
set own_ports {clk_i rst_ni}

# Ring inputs keep their own minimum delay
set ring_input_names {}
foreach ring_port $ring_inputs {
  lappend ring_input_names [get_full_name $ring_port]
}

proc worst {pin kind} {
  set value ""
  foreach property [list ${kind}_rise ${kind}_fall] {
    set text [get_property $pin $property]
    if {![string is double -strict $text] || abs($text) > 1e9} {
      continue
    }
    if {$value eq "" || ($kind eq "arrival_max" && $text > $value) || ($kind eq "slack_max" && $text < $value)} {
      set value $text
    }
  }
  return $value
}

# Split one crossing. The slack of the worst path through the pin is shared in proportion to
# the delay on each side, so the driving unit's share and the receiving unit's share add up to
# exactly one period, and either side meets its share whenever the slice meets the clock.
# Each side keeps at least 10 % of the period (260 ps), enough for a register's clock to output
# or its setup behind the port buffer and the wire between two units, which the slice timing
# before layout leaves out. A register driving a unit port took 233 ps at the slow corner.
set least_share [expr {0.10 * $period}]

proc split_point {arrival slack} {
  global period least_share
  if {$arrival eq "" || $slack eq "" || $slack >= $period || $arrival < 0} {
    return ""
  }
  set point [expr {$arrival * $period / ($period - $slack)}]
  return [expr {min(max($point, $least_share), $period - $least_share)}]
}

set report [open $::env(BUDGET_DIR)/summary.txt w]
foreach {module instance} $units {
  set found [get_cells -quiet $instance]
  if {$found eq ""} {
    puts "budgets: no instance $instance of $module in the netlist"
    exit 1
  }
  set inputs {}
  set outputs {}
  set counts [dict create slice 0 derived 0 open 0]
  set least ""

  foreach pin [get_pins $instance/*] {
    set port [string range [get_full_name $pin] [string length $instance/] end]
    if {[lsearch -exact $own_ports $port] >= 0} {
      continue
    }
    set direction [get_property $pin direction]
    if {[info exists ::env(BUDGET_TRACE)]} {
      puts "budgets: $instance $port $direction"
      flush stdout
    }
    set leaves {}
    set top_ports {}
    set connected [$pin connected_pin_iterator]
    while {[$connected has_next]} {
      set other [$connected next]
      if {[$other is_top_level_port]} {
        lappend top_ports $other
      } elseif {[$other is_leaf]} {
        lappend leaves $other
      }
    }
    $connected finish

    # Ports of the slice keep the slice budget unchanged
    if {$top_ports ne ""} {
      set top [get_ports [get_full_name [lindex $top_ports 0]]]
      set arrival ""
      foreach leaf $leaves {
        if {($direction eq "input" && [$leaf is_load]) || ($direction eq "output" && [$leaf is_driver])} {
          set leaf_arrival [worst $leaf arrival_max]
          if {$leaf_arrival ne "" && ($arrival eq "" || $leaf_arrival > $arrival)} {
            set arrival $leaf_arrival
          }
        }
      }
      if {$direction eq "input"} {
        set top_name [get_full_name $top]
        set top_min $input_min
        if {[lsearch -exact $ring_input_names $top_name] >= 0
            || [lsearch -exact $ring_input_names [regsub {\[[0-9]+\]$} $top_name {}]] >= 0} {
          set top_min $ring_input_min
        }
        lappend inputs $port [expr {$arrival eq "" ? $input_max : $arrival}] $top_min slice
      } else {
        set slack [get_property $top slack_max]
        if {$arrival eq "" || ![string is double -strict $slack] || abs($slack) > 1e9} {
          lappend outputs $port $output_max $output_min slice
        } else {
          lappend outputs $port [expr {$period - $arrival - $slack}] $output_min slice
        }
      }
      dict incr counts slice
      continue
    }

    # Crossings between units share the period at the split point
    set arrival ""
    set slack ""
    foreach leaf $leaves {
      set inside [string equal -length [string length $instance/] $instance/ [get_full_name $leaf]]
      if {$inside && (($direction eq "input" && [$leaf is_load]) || ($direction eq "output" && [$leaf is_driver]))} {
        set leaf_arrival [worst $leaf arrival_max]
        set leaf_slack [worst $leaf slack_max]
        if {$leaf_arrival ne "" && ($arrival eq "" || $leaf_arrival > $arrival)} {
          set arrival $leaf_arrival
        }
        if {$leaf_slack ne "" && ($slack eq "" || $leaf_slack < $slack)} {
          set slack $leaf_slack
        }
      }
    }
    set point [split_point $arrival $slack]

    # A crossing that the slice leaves untimed on one side asks nothing of that side. An input
    # with no path behind it, such as a tied bit, arrives at the clock edge, and an output that
    # nothing reads is due at the next one. An input whose paths in the unit end untimed keeps
    # its arrival, so a path that passes straight through still has the rest of the period.
    if {$point eq ""} {
      if {$direction eq "input" && $arrival ne ""} {
        set point [expr {min($arrival, $period - $least_share)}]
      } elseif {$direction eq "input"} {
        set point 0
      } else {
        set point $period
      }
      set kind open
    } else {
      set kind derived
      set share [expr {$direction eq "input" ? $period - $point : $point}]
      if {$least eq "" || $share < [lindex $least 0]} {
        set least [list $share $port]
      }
    }
    dict incr counts $kind
    if {$direction eq "input"} {
      lappend inputs $port $point 0 $kind
    } else {
      lappend outputs $port [expr {$period - $point}] 0 $kind
    }
  }

  # Write the unit's table, one port bit a line
  set file [open $::env(BUDGET_DIR)/$module.tcl w]
  puts $file "# Port budgets of $module, derived from the slice constraints"
  puts $file "set clock_period $period"
  puts $file "set input_budgets {"
  foreach {port max min kind} $inputs {
    puts $file [format "  {%s} %.0f %.0f %s" $port $max $min $kind]
  }
  puts $file "}"
  puts $file "set output_budgets {"
  foreach {port max min kind} $outputs {
    puts $file [format "  {%s} %.0f %.0f %s" $port $max $min $kind]
  }
  puts $file "}"
  close $file

  set line [format "budgets: %-16s %5d slice, %5d derived, %4d open port bits" $module \
              [dict get $counts slice] [dict get $counts derived] [dict get $counts open]]
  if {$least ne ""} {
    append line [format ", least unit share %.0f ps at %s" {*}$least]
  }
  puts $line
  puts $report $line
}
close $report
