# MACRO SHELVES
# The tiles of one RAM wrapper are placed side by side in shelves across the
# core, tallest RAMs first. Shelves fill in turn from the bottom and the top
# edge, so the logic lands in the band between them. Every macro is fixed
# here, which leaves nothing for the hierarchical macro placer.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# The channel keeps rows of standard cells between two halos. Without it the
# tie cells and buffers of the macro pins find no legal site.
set channel 4.0
set gap_x [expr {2 * $halo_x + $channel}]
set gap_y [expr {2 * $halo_y + $channel}]
set row_height 0.27
set site_width 0.054

# GROUPS
array set group_macros {}
array set group_height {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set name [$inst getName]
  set group [regsub {[./]g_macro.*$} $name {}]
  lappend group_macros($group) $name
  set group_height($group) [expr {double([$master getHeight]) / $dbu}]
}

proc by_height {a b} {
  set difference [expr {$::group_height($b) - $::group_height($a)}]
  if {$difference != 0} {
    return [expr {$difference > 0 ? 1 : -1}]
  }
  return [string compare $a $b]
}

# SHELVES
# A shelf is a list of macros and x positions, and its height is that of its
# tallest macro.
set shelves {}
set shelf {}
set shelf_height 0.0
set x $halo_x
foreach group [lsort -command by_height [array names group_macros]] {
  foreach name [lsort -dictionary $group_macros($group)] {
    set master [[$block findInst $name] getMaster]
    set width [expr {double([$master getWidth]) / $dbu}]
    set height [expr {double([$master getHeight]) / $dbu}]
    if {[llength $shelf] > 0 && $core_lx + $x + $width + $halo_x > $core_ux} {
      lappend shelves [list $shelf_height $shelf]
      set shelf {}
      set shelf_height 0.0
      set x $halo_x
    }
    lappend shelf [list $name $x]
    set shelf_height [expr {max($shelf_height, $height)}]
    set x [expr {$x + $width + $gap_x}]
  }
}
if {[llength $shelf] > 0} {
  lappend shelves [list $shelf_height $shelf]
}

# PLACEMENT
set bottom [expr {$core_ly + $halo_y}]
set top [expr {$core_uy - $halo_y}]
set placed 0
set index 0
foreach entry $shelves {
  lassign $entry height macros
  if {$index % 2 == 0} {
    set y [expr {$core_ly + ceil(($bottom - $core_ly) / $row_height) * $row_height}]
    set bottom [expr {$y + $height + $gap_y}]
  } else {
    set y [expr {$core_ly + floor(($top - $height - $core_ly) / $row_height) * $row_height}]
    set top [expr {$y - $gap_y}]
  }
  if {$bottom - $gap_y > $top + 0.001} {
    utl::error FLW 901 "Macro shelves need more height than the core has. Lower CORE_UTILIZATION."
  }
  foreach item $macros {
    lassign $item name x
    set x [expr {$core_lx + ceil($x / $site_width) * $site_width}]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    incr placed
  }
  incr index
}
puts "Placed $placed macros in [llength $shelves] shelves."
