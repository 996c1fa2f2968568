# Macros in GR_MACRO_COLUMNS columns (one or two) of an even number of rows, with a logic channel
# below, above and between every pair of rows. The macros have all their pins on one long edge,
# so the rows are placed back to back in pairs and every macro faces a channel: the lower row of
# a pair faces the channel below it, the upper row the channel above it. No macro sits at the die
# edge, so the unit's pins on every edge reach a channel.
#
# Nets between channels cross the macro pairs only through vertical gaps. With the columns flush
# against the core edge the one middle gap of two columns congested, so the free width is shared
# out as gaps of equal width beside every column, the gap between two columns being two of them.
# The channels between pairs hold the pins of two rows and get twice the height of the channels
# at the core edges.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]

set columns [expr {[info exists ::env(GR_MACRO_COLUMNS)] ? $::env(GR_MACRO_COLUMNS) : 2}]
if {$columns != 1 && $columns != 2} {
  error "macro columns must be 1 or 2, not $columns"
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -index 0 $macros]
set count [llength $macros]
if {$count == 0 || $count % (2 * $columns) != 0} {
  error "$columns macro columns of pairs of rows need a multiple of [expr {2 * $columns}]\
    macros, found $count"
}
set rows [expr {$count / $columns}]
set pairs [expr {$rows / 2}]

set master [[lindex $macros 0 1] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set free_width [expr {$core_ux - $core_lx - $columns * $width}]
set side_gap [expr {$free_width / (2 * $columns)}]
set column_gap [expr {2 * $side_gap}]
set free_height [expr {$core_uy - $core_ly - $rows * $height}]
set edge_channel [expr {$free_height / (2 * $pairs)}]
set middle_channel [expr {2 * $edge_channel}]
if {$side_gap < 20 || $edge_channel < 20} {
  error "core too small for the macro columns: side gap $side_gap um, channel $edge_channel um"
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

set row_y {}
set row_orientation {}
for {set pair 0} {$pair < $pairs} {incr pair} {
  set lower_y [snap [expr {$edge_channel + $pair * (2 * $height + $middle_channel)}] $row_height]
  lappend row_y $lower_y [snap_up [expr {$lower_y + $height}] $row_height]
  lappend row_orientation R0 MX
}
set column_x {}
for {set column 0} {$column < $columns} {incr column} {
  lappend column_x [expr {$side_gap + $column * ($width + $column_gap)}]
}

# Standard cells keep clear of the pin edge, so that the pins stay reachable.
set pin_keepout 6.0

set index 0
for {set row 0} {$row < $rows} {incr row} {
  for {set column 0} {$column < $columns} {incr column} {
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
