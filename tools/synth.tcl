# ============================================================================
# synth.tcl : gatesyn script for a shipped build, slow corner
# ============================================================================
#
# Usage: gatesyn tools/synth.tcl ROOT OUT_DIR THREADS FILE_LIST [TOP [NAME=VALUE ..]]

lassign $argv root out threads file_list top
set parameters [lrange $argv 5 end]
if {$top eq ""} {
  set top nsn_top
}
set reset_inputs [dict get {
  nsn_top     {i_rst_n i_axi_rst_n i_trst_n i_rep_rst_n}
  nsn_pwr_arb {i_rst_n}
  nsn_mcol    {i_rst_n}
} $top]

# Save buffer banks, four 256 x 128 macros for SAVE_DEPTH 1024
set macro_cell fakeram_256x128
set macro_count [dict get {
  nsn_top     4
  nsn_pwr_arb 0
  nsn_mcol    0
} $top]

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  error "synth.tcl: FLOW_HOME is not set, it must point at the ORFS flow"
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# ============================================================================
# Libraries
# ============================================================================
# Slow corner (SS), regular threshold
set libs [list \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib]

# The macro library is in ns and comes last, because the first library
# sets the time unit of the run. It has a single corner.
lappend libs $lib_dir/$macro_cell.lib
foreach lib $libs {
  if {![file readable $lib]} {
    error "synth.tcl: missing library $lib"
  }
}

# The platform's list without ICG*, because the capture-clock wrapper
# places ICGx1_ASAP7_75t_R on purpose. Barred, it would stay in the netlist
# but be reported as a barred cell.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
read_liberty -dont_use $dont_use {*}$libs

# ============================================================================
# Sources
# ============================================================================
set files {}
set list [open $file_list r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend files $root/$line
  }
}
close $list

set overrides {}
foreach parameter $parameters {
  if {![regexp {^[A-Z_0-9]+=[0-9]+$} $parameter]} {
    error "synth.tcl: parameter '$parameter' is not NAME=VALUE"
  }
  lappend overrides -parameter $parameter
}

read_rtl -top $top -ignore_assertions {*}$overrides {*}$files
set_reset_inputs $reset_inputs

# ============================================================================
# Settings
# ============================================================================
# Stored values keep the polarity of the RTL, for the equivalence check
set_design_rules -same_polarity -no_loops

# Units stay grouped for the area report, logic is optimised across them
set_keep_hierarchy -all -across

set_thread_count $threads

read_sdc $root/syn/$top.sdc

# Every capture clock of nsn_top leaves through its hand-placed clock gate
set domains 0
if {$top eq "nsn_top"} {
  set gates [get_cells -hierarchical *u_icg]
  set domains [llength [get_ports o_cut_clk*]]
  if {[llength $gates] != $domains} {
    error "synth.tcl: [llength $gates] clock gates found for $domains domains"
  }
  set_dont_touch $gates
}

# ============================================================================
# Build
# ============================================================================
# The inner stages guide the equivalence check and leave the netlist as it is
synthesize -removed $out/removed.tsv -stages $out/stages

set mapped 0
if {$domains > 0} {
  foreach cell [get_cells -hierarchical *u_icg] {
    if {[get_property $cell ref_name] eq "ICGx1_ASAP7_75t_R"} {
      incr mapped
    }
  }
}
if {$mapped != $domains} {
  error "synth.tcl: $mapped of $domains clock gates left in the netlist"
}

# Every bank stays a macro instance with no logic of its own
set macros [get_cells -hierarchical -filter "ref_name == $macro_cell" *]
if {[llength $macros] != $macro_count} {
  error "synth.tcl: [llength $macros] $macro_cell instances, expected $macro_count"
}

# ============================================================================
# Reports and netlist
# ============================================================================
report_results > $out/results.rpt
report_cell_usage > $out/area_by_unit.rpt
report_cell_usage -flat > $out/cells.rpt
report_worst_slack -max -digits 1 > $out/worst_slack.rpt
report_checks -path_count 10 -digits 1 > $out/paths.rpt
report_checks -path_count 10 -format end -digits 1 > $out/endpoints.rpt
report_checks -slack_max 0 -path_count 100000 -format end -digits 1 \
  > $out/failing.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Area, cells and flip-flops of each unit under the top
array set unit_cells {}
array set unit_flops {}
array set unit_area {}
foreach cell [get_cells -hierarchical *] {
  set name [get_full_name $cell]
  set slash [string first / $name]
  if {$slash < 0} {
    set unit "(top)"
  } else {
    set unit [string range $name 0 [expr {$slash - 1}]]
  }
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
    set unit_flops($unit) 0
    set unit_area($unit) 0.0
  }
  incr unit_cells($unit)
  incr unit_flops($unit) [regexp {^(DFF|SDF)} [get_property $cell ref_name]]
  set unit_area($unit) [expr {$unit_area($unit) + [get_property $cell area]}]
}

set report [open $out/unit_area.rpt w]
puts $report [format "%-20s %8s %8s %12s" unit cells flops area_um2]
set total_cells 0
set total_flops 0
set total_area 0.0
foreach unit [lsort [array names unit_cells]] {
  puts $report [format "%-20s %8d %8d %12.3f" $unit $unit_cells($unit) \
    $unit_flops($unit) $unit_area($unit)]
  incr total_cells $unit_cells($unit)
  incr total_flops $unit_flops($unit)
  set total_area [expr {$total_area + $unit_area($unit)}]
}
puts $report [format "%-20s %8d %8d %12.3f" total $total_cells $total_flops \
  $total_area]
close $report

# Worst paths out of and into the macros
if {$macro_count > 0} {
  set macro_pins [get_pins -of_objects $macros]
  report_checks -from $macro_pins -digits 1 > $out/macro_paths.rpt
  report_checks -to $macro_pins -digits 1 >> $out/macro_paths.rpt
}

# Worst path of each named group, one line each in groups.rpt and in full
# in group_paths.rpt. A group without a timed path stops the run.
set groups {}
if {$top eq "nsn_mcol"} {
  set bira [get_cells -hierarchical u_bira/*]
  set orders [get_cells -hierarchical u_bira/g_order*]
  set repair [get_cells -hierarchical {row_valid_r* row_addr_r* col_valid_r* col_io_r*}]
  set groups [list \
    "functional row remap" \
      [list -from [get_ports {i_f_waddr* i_f_raddr*}] \
        -to [get_ports {o_m_waddr* o_m_raddr*}]] \
    "functional write steering" \
      [list -from [get_ports i_f_wdata*] -to [get_ports o_m_wdata*]] \
    "functional read steering" \
      [list -from [get_ports i_m_rdata*] -to [get_ports o_f_rdata*]] \
    "repair register to memory" \
      [list -from $repair -to [get_ports o_m_*]] \
    "compare into analyzer" \
      [list -from [get_cells -hierarchical c_diff_r*] -to $bira] \
    "analyzer order loop" [list -from $orders -to $orders] \
    "analyzer to repair register" [list -from $bira -to $repair]]
} elseif {$top eq "nsn_top"} {
  set engine [get_cells -hierarchical u_mbist/*]
  set groups [list \
    "into memory BIST engine" [list -to $engine] \
    "out of memory BIST engine" [list -from $engine]]
}

set summary [open $out/groups.rpt w]
file delete $out/group_paths.rpt
foreach {name selection} $groups {
  report_checks {*}$selection -format end -digits 1 > $out/group_end.tmp
  set channel [open $out/group_end.tmp r]
  set line [gets $channel]
  close $channel
  file delete $out/group_end.tmp
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start]} {
    error "synth.tcl: no timed path in group '$name'"
  }
  puts $summary [format "%-28s %8s ps, %s to %s" $name $slack $start $end]
  report_checks {*}$selection -digits 1 >> $out/group_paths.rpt
}
close $summary

# Each bus between i_clk and TCK under a delay bound of the constraints:
# one line in crossings.rpt with its endpoint count and worst slack, and the
# worst path in full in crossing_paths.rpt. The bound is one period of the
# capturing clock, and a bus whose worst path is not required within a
# tenth of it is taken as unbounded and stops the run, as does a bus
# without a path. Names are matched as in the constraints.
proc bus_cells {path} {
  set cells {}
  foreach cell [get_cells -hierarchical *[lindex [split $path ?] end]*] {
    if {[string match *${path}* [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  return $cells
}

set buses {}
if {$top eq "nsn_top"} {
  set buses {
    "operation bus" u_tap?op_r  u_cdc?op_r clk
    "response bus"  u_cdc?rsp_r u_tap?dr_r tck
  }
}
set report [open $out/crossings.rpt w]
file delete $out/crossing_paths.rpt
foreach {name from to clock} $buses {
  set bound [get_property [get_clocks $clock] period]
  set selection [list -from [bus_cells $from] -to [bus_cells $to]]
  report_checks {*}$selection -path_count 100000 -format end -digits 1 \
    > $out/crossing_end.tmp
  set channel [open $out/crossing_end.tmp r]
  set lines [split [string trim [read $channel]] "\n"]
  close $channel
  file delete $out/crossing_end.tmp
  set ends 0
  set worst ""
  foreach line $lines {
    if {[string equal -nocase $line "no path is found"]} {
      continue
    }
    if {![regexp {^Endpoint \S+, slack (-?[0-9.]+), from \S+$} $line -> slack]} {
      error "synth.tcl: unparsed line '$line' in the $name report"
    }
    incr ends
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  report_checks {*}$selection -digits 1 > $out/crossing_one.tmp
  set channel [open $out/crossing_one.tmp r]
  set path [read $channel]
  close $channel
  file delete $out/crossing_one.tmp
  if {$ends == 0 || ![regexp {\n\s*(-?[0-9.]+)\s+required\n} $path -> required] ||
      $required > $bound || $required < 0.9 * $bound} {
    error "synth.tcl: no path of the $name under its delay bound of $bound ps"
  }
  puts $report [format "%-14s %4d endpoints, worst slack %s ps, bound %s ps" \
    $name $ends $worst $bound]
  set channel [open $out/crossing_paths.rpt a]
  puts -nonewline $channel $path
  close $channel
}
close $report

# Macro count and area, a part of the total area
set macro_area 0.0
foreach cell $macros {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}
set report [open $out/macros.rpt w]
puts $report "macros $macro_count $macro_cell"
puts $report [format "macro area %.3f" $macro_area]
close $report

write_netlist -flat -paths $out/${top}_syn.v
