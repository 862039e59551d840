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

# Only the clock is defined, so the ports carry no delay and the search sees
# the paths between registers and macros only. Port paths are timed in the
# top through the model.
create_clock -name clk -period $::env(SPB_PERIOD) [get_ports clk]
set sta_recovery_removal_checks_enabled 0

set summary [open $::env(SPB_TIMING) w]
set worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
if {![llength $worst]} {
  error "no path between registers in $::env(SPB_TOP)"
}
set worst [lindex $worst 0]
puts $summary "slack [format %.1f [get_property $worst slack]]"
puts $summary "start [get_full_name [get_property $worst startpoint]]"
puts $summary "end [get_full_name [get_property $worst endpoint]]"
close $summary

write_timing_model -library_name $::env(SPB_LIBRARY) -cell_name $::env(SPB_TOP) $::env(SPB_MODEL)
