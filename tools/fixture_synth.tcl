# ============================================================================
# fixture_synth.tcl : gatesyn script for the scan fixture
# ============================================================================
#
# Usage: gatesyn tools/fixture_synth.tcl ROOT OUT_DIR

set root [lindex $argv 0]
set out  [lindex $argv 1]

# Sources
set files {}
set list [open $root/dv/fixture/rtl/nsn_cut.f r]
foreach line [split [read $list] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} {
    lappend files $root/$line
  }
}
close $list

read_liberty $root/dv/fixture/cells.lib
read_rtl -top nsn_cut -blackbox nsn_cut_sram -ignore_assertions {*}$files
set_reset_inputs i_rst_n
set_register_policy keep
read_sdc $root/dv/fixture/nsn_cut.sdc

# Build and write
synthesize
report_results
report_cell_usage
write_netlist $out/cut_syn.v
write_json -flat $out/cut_syn.json
