# Macros in two columns of four rows, with three logic channels across the core. The macros have
# all their pins on one long edge, so the rows are placed back to back in pairs and every macro
# faces a channel: row 1 faces the bottom channel, rows 2 and 3 the middle one and row 4 the top
# one. No macro sits at the die edge, so the unit's pins on every edge reach a channel.
#
# Nets between channels cross the macro pairs only through vertical gaps. With the columns flush
# against the core edge the one middle gap congested, so a quarter of the free width goes to each
# side of the core and half to the middle.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
if {[llength $macros] != 8} {
  error "two-column macro placement needs 8 macros, found [llength $macros]"
}

set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set free_width [expr {$core_ux - $core_lx - 2 * $width}]
set side_gap [expr {$free_width / 4}]
set column_gap [expr {$free_width / 2}]
set free_height [expr {$core_uy - $core_ly - 4 * $height}]
set edge_channel [expr {$free_height / 4}]
set middle_channel [expr {$free_height / 2}]
if {$side_gap < 20 || $edge_channel < 20} {
  error "core too small for two macro columns: side gap $side_gap um, channel $edge_channel um"
}

# Rows and sites from the lower left corner of the core. The upper row of a pair starts on the
# first site row above the lower one, so that the two never overlap.
set site_width 0.48
set row_height 3.78
proc snap {offset pitch} {
  return [expr {floor($offset / $pitch + 1e-6) * $pitch}]
}
proc snap_up {offset pitch} {
  return [expr {ceil($offset / $pitch - 1e-6) * $pitch}]
}

set lower_y [snap $edge_channel $row_height]
set upper_y [snap [expr {$edge_channel + 2 * $height + $middle_channel}] $row_height]
set row_y [list \
  $lower_y \
  [snap_up [expr {$lower_y + $height}] $row_height] \
  $upper_y \
  [snap_up [expr {$upper_y + $height}] $row_height]]
set row_orientation {R0 MX R0 MX}
set column_x [list $side_gap [expr {$core_ux - $core_lx - $width - $side_gap}]]

# Standard cells keep clear of the pin edge, so that the pins stay reachable.
set pin_keepout 6.0

set index 0
foreach row {0 1 2 3} {
  foreach column {0 1} {
    set name [lindex $macros $index 0]
    set x [expr {$core_lx + [snap [lindex $column_x $column] $site_width]}]
    set y [expr {$core_ly + [lindex $row_y $row]}]
    set orientation [lindex $row_orientation $row]
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    if {$orientation eq "R0"} {
      set keepout_ly [expr {$y - $pin_keepout}]
      set keepout_uy $y
    } else {
      set keepout_ly [expr {$y + $height}]
      set keepout_uy [expr {$y + $height + $pin_keepout}]
    }
    odb::dbBlockage_create $block [expr {round($x * $dbu)}] [expr {round($keepout_ly * $dbu)}] \
      [expr {round(($x + $width) * $dbu)}] [expr {round($keepout_uy * $dbu)}]
    incr index
  }
}
