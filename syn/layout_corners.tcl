# ============================================================================
# layout_corners.tcl : sign-off figures of the routed layout per corner
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set report [open $report_file w]

# ============================================================================
# Slack per corner
# ============================================================================
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if {$scene eq "NULL" || $scene eq ""} {
    error "layout_corners.tcl: no corner $corner"
  }
  puts $report "corner $corner"
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report [format "%-5s worst slack %s" $check [sta::format_time $worst 1]]
    puts $report [format "%-5s total negative slack %s" $check \
      [sta::format_time $total 1]]
  }
}

# ============================================================================
# Routing
# ============================================================================
# A signal net with two or more pins and no wire is left unrouted
set signal_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "signal nets [format %d $signal_nets]"
puts $report "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $report "unrouted $name"
}

# ============================================================================
# Macro arcs per corner
# ============================================================================
# Worst path into each macro (its setup and hold arcs) and out of it (its
# clock-to-output arc). A macro without Liberty at a corner has no such
# path there and is written as none.
proc macro_slack {corner min_max args} {
  set ends [find_timing_paths {*}$args -path_delay $min_max -scenes $corner \
    -group_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return none
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [$inst getName]
  }
}
puts $report "macros [llength $macros]"
foreach name [lsort $macros] {
  set cell [sta::find_instance $name]
  set master [[[ord::get_db_block] findInst $name] getMaster]
  set clock_pin [sta::find_pin $name/clk]
  set inputs {}
  set outputs {}
  foreach pin [get_pins -of_objects $cell] {
    set direction [get_property $pin direction]
    if {$pin eq $clock_pin} {
      continue
    } elseif {$direction eq "input"} {
      lappend inputs $pin
    } elseif {$direction eq "output"} {
      lappend outputs $pin
    }
  }
  foreach corner $::env(CORNERS) {
    set setup  [macro_slack $corner max -to $inputs]
    set hold   [macro_slack $corner min -to $inputs]
    set output [macro_slack $corner max -from $clock_pin -through $outputs]
    puts $report "macro [string map {\\ {}} $name] [$master getName] $corner\
      setup $setup hold $hold output $output"
  }
}
# ============================================================================
# Crossings between i_clk and TCK per corner
# ============================================================================
# Each bounded bus gives its endpoint count, how many of them lack the
# delay bound, and its worst setup slack. Every other timed path between
# the two clocks is counted as an open crossing, setup and hold alike.
proc cells_at {pattern} {
  set cells {}
  foreach cell [get_cells -hierarchical *[lindex [split $pattern ?] end]*] {
    if {[string match *${pattern}* [string map {\\ {}} [get_full_name $cell]]]} {
      lappend cells $cell
    }
  }
  return $cells
}

set buses {
  operation u_tap?op_r  u_cdc?op_r
  response  u_cdc?rsp_r u_tap?dr_r
}
if {[llength [get_clocks -quiet tck]] == 0} {
  set buses {}
}
puts $report "buses [expr {[llength $buses] / 3}]"
foreach corner $::env(CORNERS) {
  foreach {name from to} $buses {
    set from_cells [cells_at $from]
    set to_cells [cells_at $to]
    if {[llength $from_cells] == 0 || [llength $to_cells] == 0} {
      error "layout_corners.tcl: no cells of the $name bus"
    }
    set ends [find_timing_paths -from $from_cells -to $to_cells -path_delay max \
      -scenes $corner -group_path_count 100000 -endpoint_path_count 1 \
      -sort_by_slack]
    set unbounded 0
    foreach end $ends {
      if {![$end is_path_delay]} {
        incr unbounded
      }
    }
    set worst none
    if {[llength $ends] > 0} {
      set worst [sta::format_time [[lindex $ends 0] slack] 1]
    }
    puts $report "bus $name $corner endpoints [llength $ends] unbounded $unbounded\
      worst slack $worst"
  }
  if {[llength $buses] > 0} {
    set open 0
    foreach {launch capture} {tck {clk cut_clk*} {clk cut_clk*} tck} {
      foreach min_max {max min} {
        foreach end [find_timing_paths -from [get_clocks $launch] \
                       -to [get_clocks $capture] -path_delay $min_max -scenes $corner \
                       -group_path_count 100000 -endpoint_path_count 1] {
          if {![$end is_path_delay]} {
            incr open
          }
        }
      }
    }
    puts $report "open crossings $corner $open"
  }
}
close $report

# Worst paths of each corner for the reader
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -fields {slew cap fanout} -digits 1 \
      > $::env(REPORTS_DIR)/6_signoff_${corner}_${delay}.rpt
  }
}
