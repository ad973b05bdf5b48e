# ============================================================================
# nsn_mcol.sdc : clock and port delays of one memory collar
# ============================================================================

# Times in ps, as in the ASAP7 libraries
set clk_period 2604

# ============================================================================
# Clock
# ============================================================================
create_clock -name clk -period $clk_period [get_ports i_clk]

# ============================================================================
# Port delays
# ============================================================================
# The same budget as the ports of nsn_top, 30 percent of the cycle outside
# the collar on each side. The functional port and the memory pins are
# joined through the collar without a flop (row remap, IO steering), so that
# path keeps the remaining 40 percent of the cycle, 1,042 ps.
set in_max  [expr {0.30 * $clk_period}]
set in_min  [expr {0.02 * $clk_period}]
set out_max [expr {0.30 * $clk_period}]
set out_min 0

set data_in [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $in_max  $data_in
set_input_delay  -clock clk -min $in_min  $data_in
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
