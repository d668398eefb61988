# Oxlip-DMC timing constraints (ps and fF, the units of the ASAP7 cell libraries)

current_design $::env(DESIGN_NAME)

set clk_name clk
set clk_port_name clk
set clk_period 1667

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port budget
#
# Every neighbour of the block (AXI interconnect, APB bridge, PHY and the reset
# synchronizer) is taken to launch from and capture into its own flops on clk.
# For setup we give the outside 500 ps (30% of the cycle) at each port for
# clock-to-Q or setup plus the wire to the block edge. For hold the outside is
# given nothing: an input may change right at the clock edge, and an output
# must hold until the edge, so every port hold check is met inside the block.
# Inputs are driven by a BUFx2 and outputs drive about four BUFx2 inputs (4 fF).
set io_delay_max 500
set io_delay_min 0
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $io_delay_max -clock $clk_name $non_clock_inputs
set_input_delay -min $io_delay_min -clock $clk_name $non_clock_inputs
set_output_delay -max $io_delay_max -clock $clk_name [all_outputs]
set_output_delay -min $io_delay_min -clock $clk_name [all_outputs]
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
