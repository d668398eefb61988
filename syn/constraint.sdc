# Oxlip-DMC timing constraints (ps and fF, the units of the ASAP7 cell libraries)

current_design $::env(DESIGN_NAME)

set clk_name clk
set clk_port_name clk
set clk_period 1667

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port budget
#
# Every neighbour of the block (AXI interconnect, APB bridge, PHY and the reset
# synchronizer) is taken to launch from and capture into its own flops on clk,
# and in the whole controller every unit's flops sit on one balanced clock
# tree. A unit laid out alone therefore times its ports against the clock
# arrival at one of its own flops (the reference pin) and not against the
# clock edge at the clock port. With the clock edge as the reference, a hold
# check at an input would ask every port path to make up the unit's whole
# insertion delay, and setup at an input would get that delay for free.
# Before the clock tree is built the clock is ideal, so the reference pin
# adds nothing.
#
# For setup the outside gets 500 ps (30% of the cycle) at each port for
# clock-to-Q or setup plus the wire to the block edge. For hold it gets
# nothing: an input may change as soon as the reference flop is clocked, and
# an output must hold until then. The neighbour's own clock-to-Q (about 29 ps
# for a DFFHQNx1 at the fast corner) is left as margin for the skew between
# the neighbour's flops and ours. Inputs are driven by a BUFx2 and outputs
# drive about four BUFx2 inputs (4 fF).
set io_delay_max 500
set io_delay_min 0
set non_clock_inputs [all_inputs -no_clocks]

# The first flop by name, so that every stage finds the same pin
set flop_names {}
foreach flop [get_cells -filter "ref_name =~ DFF*" *] {
  lappend flop_names [get_full_name $flop]
}
set reference_flop [lindex [lsort $flop_names] 0]
set io_reference [get_pins -of_objects [get_cells $reference_flop] -filter "direction == input && name == CLK"]

set_input_delay -max $io_delay_max -clock $clk_name -reference_pin $io_reference $non_clock_inputs
set_input_delay -min $io_delay_min -clock $clk_name -reference_pin $io_reference $non_clock_inputs
set_output_delay -max $io_delay_max -clock $clk_name -reference_pin $io_reference [all_outputs]
set_output_delay -min $io_delay_min -clock $clk_name -reference_pin $io_reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 4 [all_outputs]

# Reset before placement
#
# rst_n is synchronous, so it reaches every flop through D-pin logic. Until the
# flow buffers that net at placement it is one port driving thousands of pins,
# and its paths say nothing about the logic. The pre-placement timing run sets
# oxl_unplaced to leave them out. The flow never sets it, so from placement on
# the reset paths are timed like every other input.
if { [info exists ::oxl_unplaced] && $::oxl_unplaced } {
  set_false_path -from [get_ports rst_n]
}
