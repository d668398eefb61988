# Slow-corner setup timing of the synthesized netlist, run through the flow's run target

# Only the slow corner is loaded, so every slack below is a WC slack.
source $::env(SCRIPTS_DIR)/util.tcl
source_env_var_if_exists PLATFORM_TCL
set corner WC
define_corners $corner
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner $corner $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb

set ::oxl_unplaced 1
read_sdc $::env(SDC_FILE)

set out $::env(OXL_TIMING_DIR)
set paths_per_unit 200

# Constraint checks
check_setup -verbose > $out/check_setup.rpt

# Ten worst paths in full
report_checks -path_delay max -corner $corner -group_path_count 10 \
  -endpoint_path_count 1 -format full_clock_expanded \
  -fields {slew cap input_pins fanout} -digits 1 > $out/paths_wc.rpt

# Endpoints by unit
#
# The netlist is flat, so a unit is the first part of a cell name
# (u_host.u_rob...). When a unit is synthesized alone, the same rule groups
# its endpoints by submodule. Flops whose name carries no instance (the
# unit's own, or flops that Yosys renamed) form the group other, and output
# ports form a group of their own. Port names of a unit contain
# dots too (ecc.dec), so ports are told apart by the missing pin separator.
proc unit_of { name } {
  if { [string first / $name] < 0 } {
    return ports
  }
  set dot [string first . $name]
  set slash [string first / $name]
  if { $dot < 0 || $dot > $slash } {
    return other
  }
  return [string range $name 0 [expr { $dot - 1 }]]
}

# The timing graph also counts unconnected cell outputs (a spare adder sum, for
# example) as endpoints, so those are dropped here.
set endpoints {}
array set unit_pins {}
set tsv [open $out/endpoints.tsv w]
foreach pin [sta::endpoints] {
  set name [get_full_name $pin]
  if { [string first / $name] >= 0 && [get_property $pin direction] == "output" } {
    continue
  }
  lappend endpoints $pin
  set unit [unit_of $name]
  lappend unit_pins($unit) $pin
  set slack [get_property $pin slack_max]
  puts $tsv "$unit\t$name\t$slack"
}
close $tsv

# Cells on a path, counted by their driven output pins. The launching flop's
# output is not counted, so a path from an input port and a path from a flop
# through the same gates have the same depth.
proc logic_depth { path } {
  set depth 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { ![$pin is_top_level_port] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  if { ![[get_property $path startpoint] is_top_level_port] } {
    incr depth -1
  }
  return $depth
}

# Worst paths of each unit
set tsv [open $out/paths.tsv w]
foreach unit [lsort [array names unit_pins]] {
  set unit_paths [find_timing_paths -path_delay max -corner $corner \
    -to $unit_pins($unit) -group_path_count $paths_per_unit \
    -endpoint_path_count 1 -sort_by_slack]
  foreach path $unit_paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $tsv "$unit\t$start\t$end\t[get_property $path slack]\t[logic_depth $path]"
  }
}
close $tsv

# Summary, written last so that a crash leaves no complete report
set summary [open $out/summary.txt w]
puts $summary "corner $corner"
puts $summary "clock_period_ps [get_property [get_clocks clk] period]"
puts $summary "instances [llength [get_cells *]]"
puts $summary "macros [llength [get_cells -filter {ref_name == fakeregfile_64x64} *]]"
puts $summary "registers [llength [all_registers -edge_triggered]]"
puts $summary "endpoints [llength $endpoints]"
puts $summary "worst_slack_ps [worst_slack -max -corner $corner]"
puts $summary "tns_ps [total_negative_slack -max -corner $corner]"
puts $summary "end"
close $summary
