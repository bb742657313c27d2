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
set corners {WC BC}

# CHECKS
set sta_recovery_removal_checks_enabled 1
set sta_gated_clock_checks_enabled 1

proc emit {line} {
  puts $::report $line
  puts $line
}

# FALSE PATHS FROM INPUT PORTS
# The first flop behind an asynchronous input has a false path from its port
# and no other path, so no search times it. The constraints as loaded are
# written out and read back, and every pin at the end of a false path that
# starts at ports alone is collected. Such a pin counts as false where no
# search times it. This runs before the netlist cut below, which is not a
# constraint of the design.
set false_from_ports [dict create]
proc sdc_ports {args} {
  set ports {}
  foreach port [get_ports -quiet {*}$args] {
    lappend ports "port:[get_full_name $port]"
  }
  return $ports
}

proc note_false_path {args} {
  set from {}
  set to {}
  for {set i 0} {$i < [llength $args]} {incr i} {
    switch -- [lindex $args $i] {
      -from { set from [concat {*}[lindex $args [incr i]]] }
      -to { set to [concat {*}[lindex $args [incr i]]] }
      -through - -rise_from - -fall_from - -rise_to - -fall_to - -rise_through - -fall_through {
        return
      }
    }
  }
  if {[llength $from] == 0} {
    return
  }
  foreach object $from {
    if {![string match port:* $object]} {
      return
    }
  }
  foreach pin $to {
    dict set ::false_from_ports $pin 1
  }
}

set sdc_file $::env(OBJECTS_DIR)/$report_name.sdc
write_sdc $sdc_file
set reader [interp create]
interp eval $reader {proc unknown {args} {return ""}}
interp alias $reader get_ports {} sdc_ports
interp alias $reader get_pins {} get_pins -quiet
interp alias $reader set_false_path {} note_false_path
interp eval $reader [list source $sdc_file]
interp delete $reader

# The reset tree is not buffered before placement, so recovery and removal are
# cut on the synthesized netlist. The placed and routed reports time them.
if {$stage eq "synth"} {
  set_false_path -to [all_registers -async_pins]
  set recovery "recovery and removal cut (unplaced netlist, reset tree not buffered)"
} else {
  set recovery "recovery and removal timed at WC and BC"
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
lappend units ports

# A pin's name ends in its own name after the last slash.
proc pin_instance {pin} {
  set name [get_full_name $pin]
  return [string range $name 0 [expr {[string last / $name] - 1}]]
}

proc macro_pins {} {
  set pins {}
  foreach inst [$::block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend pins {*}[get_pins -of_objects [get_cells [$inst getName]] -filter "direction == input"]
    }
  }
  return $pins
}

# ENDPOINT KINDS
# Every pin with a timing check and every output port is sorted into one kind
# and one unit. Register and macro pins and output ports are taken from the
# netlist. A macro input on the clock network is a clock, and the register
# pins that OpenSTA lists for macros count as macro inputs. Any other endpoint
# is a clock gate enable when its cell drives the clock network, and the
# gate's other inputs off that network count with it. A path end at a pin
# found nowhere else counts as other. A pin tied to a constant never switches
# and is counted apart. The endpoints are read after a first search, when
# constant pins have dropped out of them.
set kinds {data async gate_enable macro_input output other}
proc add_endpoint {pin kind} {
  if {[info exists ::endpoint_kind($pin)]} {
    return
  }
  set ::endpoint_kind($pin) $kind
  set ::endpoint_unit($pin) [expr {$kind eq "output" ? "ports" : [unit_of [pin_instance $pin]]}]
  set ::endpoint_constant($pin) [expr {[sta::pin_sim_logic_value $pin] in {0 1}}]
}

# A pin whose only fanout a constant has disabled is an endpoint to the
# search as well, but it carries no check.
proc has_check {pin} {
  foreach edge [get_timing_edges -to $pin] {
    if {[sta::timing_role_is_check [$edge role]]} {
      return 1
    }
  }
  return 0
}

proc collect_endpoints {} {
  global endpoint_kind endpoint_unit endpoint_constant
  array unset endpoint_kind
  array unset endpoint_unit
  array unset endpoint_constant
  foreach port [all_outputs] {
    add_endpoint [sta::get_port_pin $port] output
  }
  foreach pin [all_registers -async_pins] {
    add_endpoint $pin async
  }
  find_timing_paths -path_delay max -group_path_count 1
  foreach pin [macro_pins] {
    if {![sta::is_clock $pin]} {
      add_endpoint $pin macro_input
    }
  }
  foreach pin [all_registers -data_pins] {
    add_endpoint $pin data
  }

  foreach pin [sta::endpoints] {
    if {[info exists endpoint_kind($pin)] || ![has_check $pin]} {
      continue
    }
    set inputs {}
    set gate 0
    foreach cell_pin [get_pins -of_objects [$pin instance]] {
      if {[sta::is_clock $cell_pin]} {
        if {[get_property $cell_pin direction] eq "output"} {
          set gate 1
        }
      } elseif {[get_property $cell_pin direction] eq "input"} {
        lappend inputs $cell_pin
      }
    }
    if {$gate} {
      foreach input $inputs {
        add_endpoint $input gate_enable
      }
    } else {
      add_endpoint $pin other
    }
  }
}

# Paths launched inside the design, from a register or a macro, are told
# apart from paths that start at an input port. A unit run alone gives its
# inputs the top level's input delay, which most of them do not see in place.
proc collect_internal_starts {} {
  set starts [all_registers -clock_pins]
  foreach pin [macro_pins] {
    if {[sta::is_clock $pin]} {
      lappend starts $pin
    }
  }
  set ::internal_starts $starts
}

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

proc detail_line {path_end} {
  return [format "%9.1f %9.1f %5d  %-13s %s -> %s" \
    [sta::time_sta_ui [$path_end slack]] \
    [sta::time_sta_ui [$path_end data_arrival_time]] \
    [logic_depth $path_end] [string map {" " _} [$path_end check_role]] \
    [point_name [get_property $path_end startpoint]] \
    [point_name [get_property $path_end endpoint]]]
}

proc detail_header {} {
  return [format "%9s %9s %5s  %-13s %s -> %s" "slack_ps" "arr_ps" depth check startpoint endpoint]
}

# SEARCHES
# One search per delay and corner covers every endpoint, and the ends come
# sorted by slack and are grouped by unit here. Recovery and removal checks
# sit in a path group of their own and the path count holds per group, so the
# count is set above the number of endpoints. Path ends do not survive the
# next search, so each one is written out before the next search.
set search_limit [expr {[llength [sta::endpoints]] + 1}]

proc search_paths {delay corner from} {
  set options [list -path_delay $delay -corner $corner -group_path_count $::search_limit \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $from] > 0} {
    lappend options -from $from
  }
  return [find_timing_paths {*}$options]
}

proc report_paths {title delay corner} {
  global endpoint_kind endpoint_unit endpoint_constant

  # All paths
  foreach unit $::units {
    set timed($unit) 0
    set failing($unit) 0
    set tns($unit) 0.0
    set details($unit) {}
    set pairs($unit) [dict create]
  }
  foreach kind $::kinds {
    set kind_timed($kind) 0
    set kind_failing($kind) 0
  }
  set seen [dict create]
  foreach path_end [search_paths $delay $corner {}] {
    set pin [$path_end pin]
    if {[dict exists $seen $pin]} {
      continue
    }
    dict set seen $pin 1
    add_endpoint $pin other
    set unit $endpoint_unit($pin)
    set kind $endpoint_kind($pin)
    set slack [$path_end slack]
    if {$timed($unit) == 0} {
      set worst($unit) [sta::time_sta_ui $slack]
      set detail [open $::detail_file a]
      puts $detail "-- $title $unit"
      close $detail
      sta::redirect_file_append_begin $::detail_file
      sta::report_path_ends [list $path_end]
      sta::redirect_file_end
    }
    incr timed($unit)
    if {$kind_timed($kind) == 0} {
      set kind_worst($kind) [sta::time_sta_ui $slack]
    }
    incr kind_timed($kind)
    if {$slack < 0} {
      incr failing($unit)
      incr kind_failing($kind)
      set tns($unit) [expr {$tns($unit) + $slack}]
    }
    set start [point_name [get_property $path_end startpoint]]
    set key "[bus_name $start] [bus_name [get_full_name $pin]]"
    if {[llength $details($unit)] < $::path_count && ![dict exists $pairs($unit) $key]} {
      dict set pairs($unit) $key 1
      lappend details($unit) [detail_line $path_end]
    }
  }

  # Paths launched inside
  foreach unit $::units {
    set inner_details($unit) {}
    set pairs($unit) [dict create]
  }
  foreach path_end [search_paths $delay $corner $::internal_starts] {
    set pin [$path_end pin]
    add_endpoint $pin other
    set unit $endpoint_unit($pin)
    if {![info exists inner($unit)]} {
      set inner($unit) [format %.1f [sta::time_sta_ui [$path_end slack]]]
    }
    set start [point_name [get_property $path_end startpoint]]
    set key "[bus_name $start] [bus_name [get_full_name $pin]]"
    if {[llength $inner_details($unit)] < $::path_count && ![dict exists $pairs($unit) $key]} {
      dict set pairs($unit) $key 1
      lappend inner_details($unit) [detail_line $path_end]
    }
  }

  # Endpoints of the design
  foreach unit $::units {
    set pins($unit) 0
  }
  foreach kind $::kinds {
    set kind_pins($kind) 0
    set kind_constant($kind) 0
    set kind_false($kind) 0
    set untimed($kind) {}
  }
  foreach pin [array names endpoint_kind] {
    set kind $endpoint_kind($pin)
    incr kind_pins($kind)
    if {$endpoint_constant($pin)} {
      incr kind_constant($kind)
      continue
    }
    incr pins($endpoint_unit($pin))
    if {[dict exists $seen $pin]} {
      continue
    }
    if {[dict exists $::false_from_ports $pin]} {
      incr kind_false($kind)
    } else {
      lappend untimed($kind) [get_full_name $pin]
    }
  }

  emit ""
  emit "== $title"
  emit [format "%-12s %9s %9s %11s %6s  %s" unit "worst_ps" "tns_ps" "internal_ps" "fail" "endpoints"]
  foreach unit $::units {
    if {$pins($unit) == 0} {
      continue
    }
    if {$timed($unit) == 0} {
      emit [format "%-12s %9s %9s %11s %6d  %d" $unit none - - 0 0]
      continue
    }
    set inner_slack [expr {[info exists inner($unit)] ? $inner($unit) : "none"}]
    emit [format "%-12s %9.1f %9.1f %11s %6d  %d" $unit \
      $worst($unit) [sta::time_sta_ui $tns($unit)] $inner_slack $failing($unit) $timed($unit)]
  }

  # A kind left out of the search shows as untimed pins. On the netlist the
  # asynchronous pins are cut on purpose and are shown as such.
  emit ""
  emit "== $title ENDPOINTS"
  emit [format "%-12s %7s %8s %6s %7s %8s %9s %6s" kind pins constant false timed untimed "worst_ps" fail]
  foreach kind $::kinds {
    set missing [llength $untimed($kind)]
    if {$kind eq "async" && $::stage eq "synth"} {
      set missing cut
    }
    set kind_slack [expr {$kind_timed($kind) ? [format %.1f $kind_worst($kind)] : "-"}]
    emit [format "%-12s %7d %8d %6d %7d %8s %9s %6d" $kind $kind_pins($kind) \
      $kind_constant($kind) $kind_false($kind) $kind_timed($kind) $missing $kind_slack \
      $kind_failing($kind)]
  }

  foreach kind $::kinds {
    if {[llength $untimed($kind)] == 0 || ($kind eq "async" && $::stage eq "synth")} {
      continue
    }
    emit ""
    emit "-- $title untimed $kind"
    foreach name [lrange [lsort $untimed($kind)] 0 [expr {$::path_count - 1}]] {
      emit "   $name"
    }
  }
  foreach unit $::units {
    if {$timed($unit) == 0} {
      continue
    }
    emit ""
    emit "-- $title $unit"
    emit [detail_header]
    foreach line $details($unit) {
      emit $line
    }
    emit ""
    emit "-- $title $unit internal"
    emit [detail_header]
    foreach line $inner_details($unit) {
      emit $line
    }
  }
}

# SUMMARY
emit "== SUMMARY"
emit "design $::env(DESIGN_NAME)"
emit "clock core_clock [get_property [get_clocks core_clock] period] ps"
emit "database $place_db"
emit "parasitics $parasitics"
emit "setup and hold at WC and BC"
emit $recovery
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
# The worst path of each unit in each search goes to the paths file in full.
set detail_file $::env(REPORTS_DIR)/${report_name}_paths.rpt
close [open $detail_file w]
set path_options {-fields {fanout net} -digits 1 -format full}
sta::parse_report_path_options report_checks path_options full 0

collect_endpoints
collect_internal_starts
foreach corner $corners {
  report_paths "SETUP $corner" max $corner
}
foreach corner $corners {
  report_paths "HOLD $corner" min $corner
}

# CLOCK SKEW
# Only the routed design has a clock tree to report.
if {$stage eq "route"} {
  emit ""
  emit "== CLOCK SKEW"
  foreach check {setup hold} {
    foreach corner $corners {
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
}

emit ""
emit "== END"
close $report
