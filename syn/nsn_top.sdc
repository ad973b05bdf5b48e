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
# Cells by their path below the top. Synthesis names a path with slashes
# and the flat netlist with dots, so each level is matched by one wildcard
# character. A path that finds nothing stops the read.
proc cells_at {path} {
  set cells {}
  foreach cell [get_cells -hierarchical *[lindex [split $path ?] end]*] {
    if {[string match *${path}* [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  if {[llength $cells] == 0} {
    error "nsn_top.sdc: no cell at $path"
  }
  return $cells
}

# Stages of one synchronizer instance, which every wrapper names meta_r and
# sync_r
proc sync_stages {instance {stages {meta_r}}} {
  set cells {}
  foreach stage $stages {
    set cells [concat $cells [cells_at $instance?$stage]]
  }
  return $cells
}

# Only the first stage is cut, so any other reader of an asynchronous pin
# stays timed and shows up. A reset synchronizer has both stages cut for
# release recovery, because the second stage still holds 0 for a cycle and
# a late release only delays the synchronized reset by a cycle.

# Safety-manager and token levels are asynchronous to i_clk
set_false_path \
  -from [get_ports {i_pwr_good i_sm_start i_sm_abort i_pwr_gnt}] \
  -to [sync_stages u_in_sync]

# Block, fence and repair resets assert asynchronously into both stages
set_false_path -from [get_ports i_rst_n] \
  -to [sync_stages u_rst_sync {meta_r sync_r}]
set_false_path -from [get_ports i_axi_rst_n] \
  -to [sync_stages u_axi_rst_sync {meta_r sync_r}]
set_false_path -from [get_ports i_rep_rst_n] \
  -to [sync_stages u_rep_rst_sync {meta_r sync_r}]

# The synchronized fence and repair resets fall through the asynchronous
# clear of their synchronizers at any time in the cycle, and u_rst_copy
# resamples them. Its rise leaves an i_clk edge and stays timed.

# Copy's first stage samples a clear-driven fall (timed only with clear arcs)
set_false_path -from [get_ports {i_axi_rst_n i_rep_rst_n}] \
  -to [sync_stages u_rst_copy]

# ============================================================================
# Crossings between i_clk and TCK
# ============================================================================
# TCK has no phase relation to i_clk. The clocks are not grouped, because a
# clock group would also drop the bus bounds below. Every crossing ends in
# the first stage of a synchronizer or in a bounded bus, and any other path
# between the clocks is timed at their closest edges and shows up.

# Request and TAP reset level enter i_clk through two-flop synchronizers
set_false_path -from [get_clocks tck] \
  -to [concat [sync_stages u_cdc?u_req_sync] [sync_stages u_cdc?u_tlr_sync]]

# Acknowledge, i_clk reset level and refusal enter TCK the same way
set_false_path -from [get_clocks {clk cut_clk*}] \
  -to [concat [sync_stages u_tap?u_ack_sync] [sync_stages u_tap?u_clk_rst_sync] \
         [sync_stages u_tap?u_refuse_sync]]

# TRST* clears its i_clk reset synchronizer from the pin, as the resets do,
# and its direct clear of the TAP flops stays timed as recovery against TCK.

# TRST* asserts asynchronously into both stages of its reset synchronizer
set_false_path -from [get_ports i_trst_n] \
  -to [sync_stages u_cdc?u_trst_rst_sync {meta_r sync_r}]

# Level synchronizer behind it samples the clear-driven fall
set_false_path -from [get_ports i_trst_n] -to [sync_stages u_cdc?u_trst_sync]

# A bus is launched with its four-phase request and read only after the
# request or acknowledge has passed two synchronizer stages. The bound is a
# plain delay, since clock latencies of unrelated clocks mean nothing, and
# the bus, held under the handshake, has no hold relation.
proc bound_bus {from to delay} {
  set_max_delay -ignore_clock_latency -from $from -to $to $delay
  set_false_path -hold -from $from -to $to
}

# Operation bus, nsn_tap op_r to nsn_acc_cdc op_r, settles within one i_clk
bound_bus [cells_at u_tap?op_r] [cells_at u_cdc?op_r] $clk_period

# Response bus, nsn_acc_cdc rsp_r to Capture-DR, settles within one TCK
bound_bus [cells_at u_cdc?rsp_r] [cells_at u_tap?dr_r] $tck_period
