source $::env(SCRIPTS_DIR)/load.tcl

# STAGE
# The same report runs on the synthesized netlist and on the placed and
# repaired design. Placed wires are estimated from the placement.
set stage [expr {[info exists ::env(LPW_STAGE)] ? $::env(LPW_STAGE) : "synth"}]

# LPW_PLACE_DB names an earlier placement result for a run that did not reach
# timing repair.
if {$stage eq "route"} {
  set place_db 6_final.odb
  load_design 6_final.odb 6_1_fill.sdc
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    error "no extracted parasitics in $spef"
  }
  read_spef $spef
  set_propagated_clock [all_clocks]
  set parasitics "extracted by OpenRCX, propagated clock"
  set report_name lpw_route_timing
} elseif {$stage eq "place"} {
  set place_db [expr {[info exists ::env(LPW_PLACE_DB)] ? $::env(LPW_PLACE_DB) : "3_6_place_repair_timing.odb"}]
  set place_sdc [expr {[file exists $::env(RESULTS_DIR)/3_place.sdc] ? "3_place.sdc" : "2_floorplan.sdc"}]
  load_design $place_db $place_sdc
  estimate_parasitics -placement
  set parasitics "estimated from placement, ideal clock"
  set report_name lpw_place_timing
} else {
  set place_db 1_synth.odb
  load_design 1_synth.odb 1_synth.sdc
  set parasitics "none (unplaced netlist, pin loads only)"
  set report_name lpw_timing
}

set report_file $::env(REPORTS_DIR)/$report_name.rpt
set report [open $report_file w]
set path_count 10
set search_count 2000

# The reset tree is not buffered before placement, so recovery and removal
# checks are cut on the netlist and only data pins are timed there. Placement
# buffers the tree, so the placed report keeps them.
if {$stage ne "place"} {
  set_false_path -to [all_registers -async_pins]
}

proc emit {line} {
  puts $::report $line
  puts $line
}

# UNITS
# A unit is the first level of the instance path below the top. Database
# names escape the brackets of generate blocks and timing names do not, so the
# escapes are dropped to key both alike.
proc unit_of {name} {
  set name [string map {\\ {}} $name]
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
array set cell_count {}
array set macro_count {}
array set cell_area {}
# Filler cells of the routed design are left out of cells and area
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {![info exists cell_count($unit)]} {
    set cell_count($unit) 0
    set macro_count($unit) 0
    set cell_area($unit) 0.0
  }
  if {[$master isBlock]} {
    incr macro_count($unit)
  } else {
    incr cell_count($unit)
  }
  set cell_area($unit) [expr {$cell_area($unit) + $area}]
}
set units [lsort [array names cell_count]]

# A pin's name ends in its own name after the last slash.
proc pin_instance {pin} {
  set name [get_full_name $pin]
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

# ENDPOINTS PER UNIT
# Register data pins, macro inputs other than the clock, and output ports.
proc collect_endpoints {} {
  global endpoints
  array unset endpoints
  foreach unit $::units {
    set endpoints($unit) {}
  }
  foreach pin [all_registers -data_pins] {
    lappend endpoints([unit_of [pin_instance $pin]]) $pin
  }
  foreach inst [$::block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
      if {![string match clk [get_property $pin lib_pin_name]]} {
        lappend endpoints([unit_of [pin_instance $pin]]) $pin
      }
    }
  }
  set endpoints(ports) [all_outputs]
}

# Paths launched inside the design, from a register or a macro, are told
# apart from paths that start at an input port. A unit run alone gives its
# inputs the top level's input delay, which most of them do not see in place.
proc collect_internal_starts {} {
  set starts [all_registers -clock_pins]
  foreach inst [$::block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      foreach pin [get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"] {
        if {[string match clk [get_property $pin lib_pin_name]]} {
          lappend starts $pin
        }
      }
    }
  }
  set ::internal_starts $starts
}
lappend units ports

# PATH DETAILS
# Logic depth counts the cells that drive the path after the launching
# register, macro or port.
proc logic_depth {path_end} {
  set depth 0
  set pins [[$path_end path] pins]
  foreach pin $pins {
    if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
      incr depth
    }
  }
  if {![[lindex $pins 0] is_top_level_port]} {
    incr depth -1
  }
  return [expr {max($depth, 0)}]
}

# Bits of one bus share a name once indices and cell suffixes are dropped.
proc bus_name {name} {
  regsub -all {\[[0-9]+\]} $name {} name
  regsub {\$_[A-Z0-9_]+_} $name {} name
  regsub {/[A-Z]+[0-9]*$} $name {} name
  return $name
}

proc point_name {object} {
  if {[catch {get_full_name $object} name]} {
    return $object
  }
  return $name
}

# One line per bus pair, for the worst paths of a search.
proc path_details {path_ends} {
  set lines {}
  array set seen {}
  foreach path_end $path_ends {
    set start [point_name [get_property $path_end startpoint]]
    set end [point_name [get_property $path_end endpoint]]
    set key "[bus_name $start] [bus_name $end]"
    if {[info exists seen($key)] || [llength $lines] >= $::path_count} {
      continue
    }
    set seen($key) 1
    lappend lines [format "%9.1f %9.1f %5d  %s -> %s" \
      [sta::time_sta_ui [$path_end slack]] \
      [sta::time_sta_ui [$path_end data_arrival_time]] \
      [logic_depth $path_end] $start $end]
  }
  return $lines
}

# Path ends do not survive the next search, so every path is written out
# before the next unit is searched.
proc report_paths {title delay corner} {
  emit ""
  emit "== $title"
  emit [format "%-12s %9s %9s %11s %6s  %s" unit "worst_ps" "tns_ps" "internal_ps" "fail" "endpoints"]
  set details {}
  foreach unit $::units {
    if {[llength $::endpoints($unit)] == 0} {
      continue
    }
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -to $::endpoints($unit) -group_path_count 1000000 -endpoint_path_count 1 \
      -slack_max 0]
    set failing [llength $ends]
    set tns 0.0
    foreach path_end $ends {
      set tns [expr {$tns + [$path_end slack]}]
    }
    set worst [find_timing_paths -path_delay $delay -corner $corner \
      -to $::endpoints($unit) -group_path_count $::search_count -endpoint_path_count 1 \
      -sort_by_slack]
    if {[llength $worst] == 0} {
      emit [format "%-12s %9s %9s %11s %6d  %d" $unit none - - 0 [llength $::endpoints($unit)]]
      continue
    }
    set worst_slack [sta::time_sta_ui [[lindex $worst 0] slack]]
    set worst_details [path_details $worst]
    set inner [find_timing_paths -path_delay $delay -corner $corner -from $::internal_starts \
      -to $::endpoints($unit) -group_path_count $::search_count -endpoint_path_count 1 -sort_by_slack]
    set inner_slack [expr {[llength $inner] ? [format %.1f [sta::time_sta_ui [[lindex $inner 0] slack]]] : "none"}]
    set inner_details [path_details $inner]
    emit [format "%-12s %9.1f %9.1f %11s %6d  %d" $unit \
      $worst_slack [sta::time_sta_ui $tns] $inner_slack \
      $failing [llength $::endpoints($unit)]]
    lappend details "" "-- $title $unit"
    lappend details [format "%9s %9s %5s  %s -> %s" "slack_ps" "arr_ps" depth startpoint endpoint]
    set details [concat $details $worst_details]
    lappend details "" "-- $title $unit internal"
    lappend details [format "%9s %9s %5s  %s -> %s" "slack_ps" "arr_ps" depth startpoint endpoint]
    set details [concat $details $inner_details]
  }
  foreach line $details {
    emit $line
  }
}

# SUMMARY
emit "== SUMMARY"
emit "design $::env(DESIGN_NAME)"
emit "clock core_clock [get_property [get_clocks core_clock] period] ps"
emit "database $place_db"
emit "parasitics $parasitics"
emit ""
emit "== AREA"
emit [format "%-12s %8s %7s %12s" unit cells macros "area_um2"]
set total_cells 0
set total_macros 0
set total_area 0.0
foreach unit [lrange $units 0 end-1] {
  emit [format "%-12s %8d %7d %12.1f" $unit $cell_count($unit) $macro_count($unit) $cell_area($unit)]
  incr total_cells $cell_count($unit)
  incr total_macros $macro_count($unit)
  set total_area [expr {$total_area + $cell_area($unit)}]
}
emit [format "%-12s %8d %7d %12.1f" total $total_cells $total_macros $total_area]

# SETUP AND HOLD
collect_endpoints
collect_internal_starts
report_paths "SETUP WC" max WC
report_paths "HOLD BC" min BC

# CLOCK SKEW
# Only the routed design has a clock tree to report.
if {$stage eq "route"} {
  emit ""
  emit "== CLOCK SKEW"
  foreach {check corner} {setup WC hold BC} {
    with_output_to_variable skew_text [list report_clock_skew -$check -corner $corner -digits 1]
    set skew none
    foreach line [split $skew_text "\n"] {
      if {[regexp {^\s*(-?[0-9.]+)\s+(?:setup |hold )?skew\s*$} $line -> value]} {
        set skew $value
      }
    }
    emit "$check $corner $skew"
  }
}

# WORST PATH PER UNIT
set detail_file $::env(REPORTS_DIR)/${report_name}_paths.rpt
close [open $detail_file w]
foreach unit $units {
  if {[llength $endpoints($unit)] > 0} {
    report_checks -path_delay max -corner WC -to $endpoints($unit) \
      -fields {fanout net} -digits 1 -format full >> $detail_file
  }
}

emit ""
emit "== END"
close $report
