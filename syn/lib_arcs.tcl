# Cells whose timing arcs differ between the WC and BC libraries, run through the flow's run target

source $::env(SCRIPTS_DIR)/util.tcl

proc library_names { } {
  set names {}
  set iterator [sta::liberty_library_iterator]
  while { [$iterator has_next] } {
    lappend names [[$iterator next] name]
  }
  $iterator finish
  return $names
}

proc arc_sets { cell } {
  set arcs {}
  foreach arc_set [$cell timing_arc_sets] {
    set when [$arc_set sdf_cond]
    lappend arcs "[[$arc_set from] name] -> [[$arc_set to] name] [$arc_set role]\
      [expr { $when == {} ? {always} : "when $when" }]"
  }
  return [lsort $arcs]
}

# Libraries of each corner, read in the order and by the commands of the flow
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
set wc_libs [library_names]
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
set bc_libs {}
foreach name [library_names] {
  if { $name ni $wc_libs } {
    lappend bc_libs $name
  }
}

# Arc sets of every WC cell against the BC cell of the same name
set out [open $::env(OXL_LIB_ARCS) w]
set compared 0
set differ 0
foreach wc_lib $wc_libs {
  foreach wc_cell [get_lib_cells $wc_lib/*] {
    set name [get_name $wc_cell]
    set bc_cell {}
    foreach bc_lib $bc_libs {
      set found [get_lib_cells -quiet $bc_lib/$name]
      if { $found != {} } {
        set bc_cell $found
      }
    }
    if { $bc_cell == {} } {
      continue
    }
    incr compared
    set wc_arcs [arc_sets $wc_cell]
    set bc_arcs [arc_sets $bc_cell]
    if { $wc_arcs == $bc_arcs } {
      continue
    }
    incr differ
    puts $out "cell $name ([get_full_name $wc_cell] against [get_full_name $bc_cell])"
    foreach arc $wc_arcs {
      if { $arc ni $bc_arcs } {
        puts $out "  WC only: $arc"
      }
    }
    foreach arc $bc_arcs {
      if { $arc ni $wc_arcs } {
        puts $out "  BC only: $arc"
      }
    }
  }
}
puts $out "compared $compared"
puts $out "differ $differ"
puts $out "end"
close $out
