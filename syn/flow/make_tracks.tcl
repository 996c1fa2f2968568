set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# The platform's own track script puts the horizontal layers on a 0.48 um pitch and Metal2 and
# Metal4 on 0.42 um, the reverse of the technology LEF. A 3.78 um row is then 7.875 tracks high
# and a 0.48 um site 1.14 tracks wide, so one master sees up to 56 track offsets and detailed
# routing analyses pin access for each as a unique instance. These tracks follow the LEF (nine
# to a row, one to a site) and start at the core origin, so a master has one offset only.
set horizontal_pitch 0.42
set vertical_pitch 0.48
set x_offset [expr {([$core xMin] % round($vertical_pitch * $dbu)) / double($dbu)}]
set y_offset [expr {([$core yMin] % round($horizontal_pitch * $dbu)) / double($dbu)}]

foreach layer {Metal1 Metal2 Metal3 Metal4 Metal5} {
  make_tracks $layer -x_offset $x_offset -x_pitch $vertical_pitch \
    -y_offset $y_offset -y_pitch $horizontal_pitch
}
make_tracks TopMetal1 -x_offset 1.64 -x_pitch 2.28 -y_offset 1.64 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0 -x_pitch 4.0 -y_offset 2.0 -y_pitch 4.0
