# =============================================================================
# hier_sta.tcl : setup timing of a top linked from its block netlists
# =============================================================================

set models $::env(SPB_MODELS)
foreach library [concat $::env(SPB_LIBS) $::env(SPB_MODEL_LIBS)] {
  read_liberty $library
}
foreach netlist $::env(SPB_NETLISTS) {
  read_verilog $netlist
}
link_design -no_black_boxes $::env(SPB_TOP)
read_sdc $::env(SPB_SDC)

# Before placement the reset nets are unbuffered, so only data pins are timed,
# as in the unit summaries.
set sta_recovery_removal_checks_enabled 0

set summary [open $::env(SPB_TIMING) w]

proc put {key value} {
  global summary
  puts $summary [format "%-22s %s" $key $value]
}

# -----------------------------------------------------------------------------
# Block instances
# -----------------------------------------------------------------------------
# The glue is flat, so every hierarchical instance is a block linked as a
# netlist. The other blocks are instances of their timing models.
set block_cells [get_cells -quiet -hierarchical -filter "is_hierarchical == 1" *]
set model_cells {}
foreach model $models {
  set cells [get_cells -quiet -hierarchical -filter "ref_name == $model" *]
  if {![llength $cells]} {
    error "no instance of the model $model in $::env(SPB_TOP)"
  }
  set model_cells [concat $model_cells $cells]
}
set blocks {}
foreach cell [concat $block_cells $model_cells] {
  lappend blocks [get_full_name $cell]
}
if {![llength $blocks]} {
  error "no block instances in $::env(SPB_TOP)"
}
set blocks [lsort -decreasing -command {apply {{a b} {
  expr {[string length $a] - [string length $b]}
}}} $blocks]
put block_instances [llength $block_cells]
put model_instances [llength $model_cells]

proc owner {pin} {
  global blocks
  if {[$pin is_top_level_port]} {
    return port
  }
  set name [get_full_name $pin]
  foreach block $blocks {
    if {[string first "$block/" $name] == 0} {
      return $block
    }
  }
  return glue
}

proc crossing {path_end} {
  set chain {}
  foreach point [get_property $path_end points] {
    set part [owner [get_property $point pin]]
    if {$part ne [lindex $chain end]} {
      lappend chain $part
    }
  }
  return [join $chain " > "]
}

proc path_cells {path_end} {
  set steps {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      set cell [get_cells -of_objects $pin]
      lappend steps "[get_property $cell ref_name] [get_full_name $pin]"
    }
  }
  return $steps
}

# A path end is read out before the next search, which can leave it invalid.
proc records {path_ends} {
  set result {}
  foreach path_end $path_ends {
    lappend result [list [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]] \
      [crossing $path_end]]
  }
  return $result
}

proc put_record {key record} {
  lassign $record slack start end chain
  put ${key}_slack_ps [format %.1f $slack]
  put ${key}_start    $start
  put ${key}_end      $end
  put ${key}_blocks   $chain
}

# -----------------------------------------------------------------------------
# Worst setup path
# -----------------------------------------------------------------------------
set worst [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1]
if {![llength $worst]} {
  error "no constrained path in $::env(SPB_TOP)"
}
set worst [lindex $worst 0]
set worst_slack [get_property $worst slack]
set steps [path_cells $worst]
put_record setup_wc [lindex [records [list $worst]] 0]
put setup_wc_depth [llength $steps]
foreach step $steps {
  put "  " $step
}

# -----------------------------------------------------------------------------
# Failing endpoints
# -----------------------------------------------------------------------------
put failing_endpoints [sta::endpoint_violation_count max]
set failing_max 50
set index 0
foreach record [records [find_timing_paths -path_delay max -sort_by_slack -slack_max 0 \
  -group_path_count $failing_max -endpoint_path_count 1]] {
  put_record fail_[incr index] $record
}

# -----------------------------------------------------------------------------
# Paths across block boundaries
# -----------------------------------------------------------------------------
# Paths through the ports of netlist blocks, into the models and out of them.
# The worst path of each chain of blocks is listed.
set cross_max 20
set options [list -path_delay max -sort_by_slack -group_path_count 500 -endpoint_path_count 1]
set crossing_records {}
if {[llength $block_cells]} {
  set boundary [get_pins -of_objects $block_cells]
  lappend crossing_records {*}[records [find_timing_paths {*}$options -through $boundary]]
}
if {[llength $model_cells]} {
  set model_inputs [get_pins -of_objects $model_cells -filter "direction == input && name != clk"]
  lappend crossing_records {*}[records [find_timing_paths {*}$options -to $model_inputs]]
  set model_clocks [get_pins -of_objects $model_cells -filter "name == clk"]
  lappend crossing_records {*}[records [find_timing_paths {*}$options -from $model_clocks]]
}
set seen {}
set index 0
foreach record [lsort -real -index 0 $crossing_records] {
  set chain [lindex $record 3]
  if {[string first " > " $chain] < 0 || $chain in $seen || $index >= $cross_max} {
    continue
  }
  lappend seen $chain
  put_record cross_[incr index] $record
}
if {!$index} {
  error "no constrained path across a block boundary in $::env(SPB_TOP)"
}

put link_timing_ok [expr {$worst_slack >= 0 ? "yes" : "no"}]
close $summary
