# =============================================================================
# hier_model.tcl : internal timing and timing model of one block
# =============================================================================

foreach library $::env(SPB_LIBS) {
  read_liberty $library
}
foreach netlist $::env(SPB_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(SPB_TOP)
read_sdc $::env(SPB_SDC)
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Paths inside the block
# -----------------------------------------------------------------------------
# The top times the port paths through the model, so the block's own figure
# covers register and macro paths only.
set worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {![llength $worst]} {
  error "no path between registers in $::env(SPB_TOP)"
}
set worst [lindex $worst 0]
set summary [open $::env(SPB_TIMING) w]
puts $summary "slack [format %.1f [get_property $worst slack]]"
puts $summary "start [get_full_name [get_property $worst startpoint]]"
puts $summary "end [get_full_name [get_property $worst endpoint]]"
close $summary

# -----------------------------------------------------------------------------
# Timing model
# -----------------------------------------------------------------------------
# The model sets the port delays and loads aside, and its check arcs carry no
# clock uncertainty, because the top applies its own.
write_timing_model -library_name $::env(SPB_LIBRARY) -cell_name $::env(SPB_TOP) $::env(SPB_MODEL)
