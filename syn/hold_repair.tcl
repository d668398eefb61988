# Hold repair budget of the clock-tree and global-route stages (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL)

# A unit whose inputs go straight into flops needs a hold buffer or two on
# every input once the clock tree adds its insertion delay against the 0 ps
# hold budget of the ports. repair_timing stops at 20% of the instance count
# by default, which oxl_map (253 cells behind about 490 ports) reached with
# 83 endpoints still failing, so we let it use up to one buffer per instance.
set ::oxl_hold_buffer_percent 100

if { [info procs oxl_repair_timing_stock] eq "" } {
  rename repair_timing_helper oxl_repair_timing_stock
  proc repair_timing_helper { args } {
    oxl_repair_timing_stock -max_buffer_percent $::oxl_hold_buffer_percent {*}$args
  }
}
