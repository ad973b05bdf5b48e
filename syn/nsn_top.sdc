# ============================================================================
# nsn_top.sdc : clocks, port delays and exceptions of nsn_top
# ============================================================================

# Times in ps, as in the ASAP7 libraries
set clk_period 2604
set tck_period 20000

# ============================================================================
# Clocks
# ============================================================================
create_clock -name clk -period $clk_period [get_ports i_clk]
create_clock -name tck -period $tck_period [get_ports i_tck]

# Capture clocks at the clock-gate outputs, one per domain
foreach gclk [get_pins -hierarchical *u_icg/GCLK] {
  if {![regexp {g_occ\\?\[(\d+)\\?\]} [get_full_name $gclk] -> domain]} {
    error "nsn_top.sdc: no domain index in [get_full_name $gclk]"
  }
  create_generated_clock -name cut_clk$domain -source [get_ports i_clk] \
    -divide_by 1 $gclk
}

# TCK has no phase relation to i_clk. The TAP hands its requests over
# through synchronizers, so no path between the two is timed.
set_clock_groups -asynchronous \
  -group [get_clocks {clk cut_clk*}] \
  -group [get_clocks tck]

# ============================================================================
# Port delays
# ============================================================================
# Budget of 30 percent of the cycle outside the block on each side, and at
# least the clock-to-output of an external flop on the short side
set clk_in_max  [expr {0.30 * $clk_period}]
set clk_in_min  [expr {0.02 * $clk_period}]
set clk_out_max [expr {0.30 * $clk_period}]
set clk_out_min 0
set tck_in_max  [expr {0.30 * $tck_period}]
set tck_in_min  [expr {0.02 * $tck_period}]
set tck_out_max [expr {0.30 * $tck_period}]
set tck_out_min 0

# JTAG pins
set jtag_data_in  [get_ports {i_tms i_tdi}]
set jtag_reset_in [get_ports i_trst_n]
set jtag_out      [get_ports {o_tdo o_tdo_en}]

# The capture clocks leave as clocks and carry no data delay
set clock_in  [get_ports {i_clk i_tck}]
set clock_out [get_ports {o_cut_clk*}]

set clk_in  [delete_from_list [all_inputs] \
  [concat $clock_in $jtag_data_in $jtag_reset_in]]
set clk_out [delete_from_list [all_outputs] [concat $clock_out $jtag_out]]

set_input_delay  -clock clk -max $clk_in_max  $clk_in
set_input_delay  -clock clk -min $clk_in_min  $clk_in
set_output_delay -clock clk -max $clk_out_max $clk_out
set_output_delay -clock clk -min $clk_out_min $clk_out

# The host drives TMS and TDI on the falling edge of TCK
set_input_delay  -clock tck -clock_fall -max $tck_in_max $jtag_data_in
set_input_delay  -clock tck -clock_fall -min $tck_in_min $jtag_data_in
set_input_delay  -clock tck -max $tck_in_max $jtag_reset_in
set_input_delay  -clock tck -min $tck_in_min $jtag_reset_in
set_output_delay -clock tck -max $tck_out_max $jtag_out
set_output_delay -clock tck -min $tck_out_min $jtag_out

# ============================================================================
# Synchronizers
# ============================================================================
# Every synchronizer wrapper names its first stage meta_r
set sync_first [get_cells -hierarchical *meta_r*]

# The safety-manager and token inputs are asynchronous levels. Only the path
# into the first synchronizer stage is cut, where metastability is resolved
# by design. Any other reader of these pins stays timed and shows up.
set_false_path \
  -from [get_ports {i_pwr_good i_sm_start i_sm_abort i_pwr_gnt}] \
  -to $sync_first

# TRST* is also sampled on i_clk, through a synchronizer, for the same
# reason. Its direct clear of the TAP flops is a recovery check against TCK
# and stays timed.
set_false_path -from $jtag_reset_in -to $sync_first

# The resets assert asynchronously into both stages of their synchronizer.
# Release recovery is cut there because the second stage still holds 0 for
# a cycle, so a late release only delays the synchronized reset by a cycle.
# The synchronized reset itself is an ordinary i_clk path and stays timed.
# The cell pattern matches the stages of every synchronizer, but only the
# three reset synchronizers are reached from these ports, so only they are
# cut. The repair reset is the partition's power-on reset.
set reset_sync [get_cells -hierarchical {*meta_r* *sync_r*}]
set_false_path -from [get_ports {i_rst_n i_axi_rst_n i_rep_rst_n}] -to $reset_sync
