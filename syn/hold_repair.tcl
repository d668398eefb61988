# Hold repair budget of the clock-tree and global-route stages (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL)

# repair_timing stops at 20% of the instance count by default. A unit that is
# mostly flops behind its ports can need a hold buffer on a large share of
# its port paths once the clock tree is in, so we let it use up to one buffer
# per instance.
set ::oxl_hold_buffer_percent 100

if { [info procs oxl_repair_timing_stock] eq "" } {
  rename repair_timing_helper oxl_repair_timing_stock
  proc repair_timing_helper { args } {
    oxl_repair_timing_stock -max_buffer_percent $::oxl_hold_buffer_percent {*}$args
  }
}
