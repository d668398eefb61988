# Register-file macros in two columns along the core's left and right edges

# Every signal pin of fakeregfile_64x64 sits on its left edge, on every other
# M4 track. We turn the left column with MY and keep the right one at R0, so
# each column's pins face the open core and no macro's pins face another
# macro. The rows in front of the pins are cut by MACRO_ROWS_HALO_X.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
if { $count == 0 } {
  error "macro_columns: no macros to place"
}

set master [[lindex $macros 0 1] getMaster]
set width [expr { double([$master getWidth]) / $dbu }]
set height [expr { double([$master getHeight]) / $dbu }]
foreach entry $macros {
  if { [[[lindex $entry 1] getMaster] getName] != [$master getName] } {
    error "macro_columns: [lindex $entry 0] is not a [$master getName]"
  }
}

# Column geometry
#
# Half a micron from the core edge leaves place_macro room to snap the pins to
# the track grid.
set core_x0 [expr { double([$core xMin]) / $dbu }]
set core_x1 [expr { double([$core xMax]) / $dbu }]
set core_y0 [expr { double([$core yMin]) / $dbu }]
set core_y1 [expr { double([$core yMax]) / $dbu }]
set edge 0.5
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set per_column [expr { ($count + 1) / 2 }]
set gap [expr { ($core_y1 - $core_y0 - $per_column * $height) / $per_column }]
if { $gap < 2 * $halo_y } {
  error "macro_columns: $per_column macros of [format %.2f $height] um leave a gap of\
    [format %.2f $gap] um in a core [format %.2f [expr { $core_y1 - $core_y0 }]] um tall,\
    below twice the halo of $halo_y um"
}
if { 2 * ($width + $edge) + 2 * $::env(MACRO_ROWS_HALO_X) >= $core_x1 - $core_x0 } {
  error "macro_columns: the core is too narrow for two columns"
}

# Placement
set index 0
foreach entry $macros {
  set column [expr { $index / $per_column }]
  set row [expr { $index % $per_column }]
  set y [expr { $core_y0 + $gap / 2 + $row * ($height + $gap) }]
  if { $column == 0 } {
    set x [expr { $core_x0 + $edge }]
    set orientation MY
  } else {
    set x [expr { $core_x1 - $edge - $width }]
    set orientation R0
  }
  log_cmd place_macro -macro_name [lindex $entry 0] \
    -location [list [format %.3f $x] [format %.3f $y]] -orientation $orientation
  incr index
}
