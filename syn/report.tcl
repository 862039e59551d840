# =============================================================================
# report.tcl : size, timing and routing summary of a flow result
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage   $::env(SPB_STAGE)
set summary [open $::env(SPB_SUMMARY) w]

proc put {key value} {
  global summary
  puts $summary [format "%-22s %s" $key $value]
}

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "unknown stage $stage"
}

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
# Fill, tap and decap cells are left out of the count and the area, and
# supply pins out of the pin count.
set cells       0
set macros      0
set cell_area   0.0
set macro_area  0.0
set macro_names {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    lappend macro_names [$master getName]
  } elseif {![regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

put design         [$block getName]
put stage          $stage
put cells          $cells
set pins 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] ni {POWER GROUND}} {
    incr pins
  }
}
put pins           $pins
put cell_area_um2  [format %.1f $cell_area]
put macros         $macros
put macro_area_um2 [format %.1f $macro_area]
set macro_counts {}
foreach name [lsort -unique $macro_names] {
  lappend macro_counts "[llength [lsearch -all $macro_names $name]]x$name"
}
put macro_kinds    [expr {$macros ? [join $macro_counts ,] : "none"}]

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Before placement the reset nets are unbuffered, so synthesis is timed at data
# pins only (register and macro inputs and outputs). The routed design is timed
# at every endpoint.
proc data_endpoints {} {
  set macro_cells [get_cells -quiet -filter "ref_name =~ fake*"]
  set macro_inputs {}
  if {[llength $macro_cells]} {
    set macro_inputs [get_pins -of_objects $macro_cells -filter "direction == input && name != clk"]
  }
  return [concat [all_registers -data_pins] [all_outputs] $macro_inputs]
}

proc worst_path {min_max corner scope} {
  global stage
  set options [list -path_delay $min_max -corner $corner -sort_by_slack -group_path_count 1]
  if {$scope eq "registers"} {
    lappend options -from [all_registers -clock_pins] -to [all_registers -data_pins]
  } elseif {$stage eq "synth"} {
    lappend options -to [data_endpoints]
  }
  set ends [find_timing_paths {*}$options]
  if {![llength $ends]} {
    error "no constrained $min_max path at corner $corner ($scope)"
  }
  return [lindex $ends 0]
}

proc path_cells {path_end} {
  set steps {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      set inst [get_cells -of_objects $pin]
      set net  [get_full_name [get_nets -of_objects $pin]]
      lappend steps "[get_property $inst ref_name] [get_full_name $pin] -> $net"
    }
  }
  return $steps
}

# The register to register figure shows the worst internal loop, which port
# paths can hide.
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
  set steps [path_cells $path_end]
  put ${key}_depth    [llength $steps]
  foreach step $steps {
    put "  " $step
  }
  if {$slack < 0} {
    incr negative
  }
}

put timing_ok [expr {$negative == 0 ? "yes" : "no"}]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terms > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  put unrouted_nets $unrouted

  # The router's last violation count stands, and a marker file with anything
  # in it counts as a violation too.
  set route_log $::env(LOG_DIR)/5_2_route.log
  set drc_file  $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $route_log] || ![file exists $drc_file]} {
    error "router log or DRC report missing"
  }
  set counts [regexp -all -inline {Number of violations = (\d+)} [read [open $route_log]]]
  if {![llength $counts]} {
    error "no violation count in $route_log"
  }
  set violations [lindex $counts end]
  if {$violations == 0 && [file size $drc_file] > 0} {
    set violations 1
  }
  put route_drc $violations
}

close $summary
