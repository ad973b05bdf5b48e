# ============================================================================
# layout_keep.tcl : keeps the capture-clock gates through layout
# ============================================================================

# The platform bars ICG* cells, and the clock-gate wrapper places
# ICGx1_ASAP7_75t_R by name. Repairs must neither size nor remove them.
set gates [get_cells -hierarchical *u_icg]
foreach gate $gates {
  set master [get_property [get_property $gate liberty_cell] name]
  if {$master ne "ICGx1_ASAP7_75t_R"} {
    error "layout_keep.tcl: [get_full_name $gate] is $master"
  }
}
set_dont_touch $gates
puts "layout_keep.tcl: [llength $gates] clock gates kept"
