# ============================================================================
# nsn_pwr_arb.sdc : clock, port delays and exceptions of nsn_pwr_arb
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
# Same budget as nsn_top, 30 percent of the cycle outside the block
set clk_in_max  [expr {0.30 * $clk_period}]
set clk_in_min  [expr {0.02 * $clk_period}]
set clk_out_max [expr {0.30 * $clk_period}]
set clk_out_min 0

set data_in [delete_from_list [all_inputs] [get_ports i_clk]]

set_input_delay  -clock clk -max $clk_in_max  $data_in
set_input_delay  -clock clk -min $clk_in_min  $data_in
set_output_delay -clock clk -max $clk_out_max [all_outputs]
set_output_delay -clock clk -min $clk_out_min [all_outputs]

# ============================================================================
# Synchronizers
# ============================================================================
# The token requests come from other partitions as asynchronous four-phase
# levels. Only the path into the first synchronizer stage is cut, where
# metastability is resolved by design.
set_false_path -from [get_ports i_req*] -to [get_cells -hierarchical *meta_r*]
