# =============================================================================
# report.tcl : size, timing and routing summary of a flow result
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
package require json

set stage   $::env(SPB_STAGE)
set summary [open $::env(SPB_SUMMARY) w]

proc put {key value} {
  global summary
  puts $summary [format "%-22s %s" $key $value]
}

proc read_metrics {path} {
  if {![file exists $path]} {
    error "flow metrics $path missing"
  }
  set channel [open $path]
  set metrics [json::json2dict [read $channel]]
  close $channel
  return $metrics
}

proc metric {metrics key {default ""}} {
  if {[dict exists $metrics $key]} {
    return [dict get $metrics $key]
  }
  if {$default eq ""} {
    error "flow metric $key missing"
  }
  return $default
}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
# The flow writes no size metrics before the floorplan, so after synthesis
# they are written here by its own metric commands. The floorplan's port
# count is taken after the layout, because the power grid adds supply pins.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set path $::env(LOG_DIR)/1_spb_size.json
  utl::open_metrics $path
  report_design_area_metrics
  utl::close_metrics $path
  set flow_metrics [read_metrics $path]
  set ports [metric $flow_metrics design__io]
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set flow_metrics [dict create]
  dict for {key value} [read_metrics $::env(LOG_DIR)/6_report.json] {
    dict set flow_metrics [string map {finish__ ""} $key] $value
  }
  set ports [metric [read_metrics $::env(LOG_DIR)/2_1_floorplan.json] floorplan__design__io]
} else {
  error "unknown stage $stage"
}

# Tap cells are left out of the count and the area. The flow writes its
# metrics to six significant digits, so an area past 100,000 um2 loses its
# decimal.
set taps      [metric $flow_metrics design__instance__count__class:tap_cell 0]
set taps_area [metric $flow_metrics design__instance__area__class:tap_cell 0]
set macros    [metric $flow_metrics design__instance__count__macros]

put design         [[ord::get_db_block] getName]
put stage          $stage
put cells          [expr {[metric $flow_metrics design__instance__count__stdcell] - $taps}]
put pins           $ports
put cell_area_um2  [format %.1f [expr {[metric $flow_metrics design__instance__area__stdcell] - $taps_area}]]
put macros         $macros
put macro_area_um2 [format %.1f [metric $flow_metrics design__instance__area__macros]]

set macro_cells [get_cells -quiet -filter "ref_name =~ fake*" *]
set kinds {}
foreach cell $macro_cells {
  dict incr kinds [get_property $cell ref_name]
}
set macro_counts {}
foreach name [lsort [dict keys $kinds]] {
  lappend macro_counts "[dict get $kinds $name]x$name"
}
put macro_kinds    [expr {$macros ? [join $macro_counts ,] : "none"}]

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Before placement the reset nets are unbuffered, so synthesis is timed at data
# pins only (register and macro inputs and outputs). The routed design is timed
# at every endpoint. The register to register figure shows the worst internal
# loop, which port paths can hide.
proc worst_path {min_max corner scope} {
  global stage macro_cells
  set options [list -path_delay $min_max -corner $corner -sort_by_slack -group_path_count 1]
  if {$scope eq "registers"} {
    lappend options -from [all_registers -clock_pins] -to [all_registers -data_pins]
  } elseif {$stage eq "synth"} {
    set macro_inputs [get_pins -quiet -of_objects $macro_cells -filter "direction == input && name != clk"]
    lappend options -to [concat [all_registers -data_pins] [all_outputs] $macro_inputs]
  }
  set ends [find_timing_paths {*}$options]
  if {![llength $ends]} {
    error "no constrained $min_max path at corner $corner ($scope)"
  }
  return [lindex $ends 0]
}

set checks {setup WC max all setup_reg WC max registers}
if {$stage eq "final"} {
  lappend checks setup BC max all hold WC min all hold BC min all
}

set negative 0
foreach {check corner min_max scope} $checks {
  set path_end [worst_path $min_max $corner $scope]
  set slack [get_property $path_end slack]
  set key "${check}_[string tolower $corner]"
  put ${key}_slack_ps [format %.1f $slack]
  put ${key}_start    [get_full_name [get_property $path_end startpoint]]
  put ${key}_end      [get_full_name [get_property $path_end endpoint]]
  if {$slack < 0} {
    incr negative
  }
}

# After the layout the flow's own worst slacks over both corners count too.
if {$stage eq "final"} {
  foreach check {setup hold} {
    if {[metric $flow_metrics timing__${check}__ws] < 0} {
      incr negative
    }
  }
}
put timing_ok [expr {$negative == 0 ? "yes" : "no"}]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# design_is_routed gives no count, so any unrouted net is reported as one
# and listed in the log.
if {$stage eq "final"} {
  put unrouted_nets [expr {[design_is_routed -verbose] ? 0 : 1}]
  put route_drc     [metric [read_metrics $::env(LOG_DIR)/5_2_route.json] detailedroute__route__drc_errors]
}

close $summary
