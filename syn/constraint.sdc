# asap7 times are in ps
set clk_period 3000
# a unit laid out alone has the ports clk and rst_n of its own
if {[llength [get_ports -quiet clk_core]]} {
  set clk_port clk_core
  set rst_port rst_core_n
} else {
  set clk_port clk
  set rst_port rst_n
}
create_clock -name clk_core -period $clk_period [get_ports $clk_port]

# neighbours on clk_core use up to 900 ps of each path and need 50 ps of hold.
# In the whole block one clock tree reaches every unit, so a neighbour's flop
# is clocked about as late as this unit's own; a unit laid out alone has a
# clock port with no latency in front of it. The ports are therefore timed
# as if each neighbour's clock arrived nbr_latency after the port: 150 ps,
# within the 75 to 290 ps insertion delay that the units' own trees had in
# their first layout. Without it a unit whose own tree is deep (bv_ecn, about
# 190 ps) sees hold violations on every input that loads a register straight
# from the port, which would not exist in the block.
# bv_pwr is a few hundred cells whose own tree was about 55 ps deep, so there a
# neighbour 150 ps late would hold every output 100 ps past the unit's own
# clock, more hold buffering than the flow allows for a design that small. Its
# neighbour is taken at 50 ps.
set nbr_latency 150
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "bv_pwr"} {
  set nbr_latency 50
}
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_core -max [expr {900 + $nbr_latency}] $inputs
set_input_delay -clock clk_core -min [expr {50 + $nbr_latency}] $inputs
set_output_delay -clock clk_core -max [expr {900 - $nbr_latency}] [all_outputs]
set_output_delay -clock clk_core -min [expr {-50 - $nbr_latency}] [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# bv_top's reset is asserted asynchronously and released through bv_rst_sync,
# so its port is not timed against clk_core. A unit laid out alone takes its
# reset from that synchronizer, a register on clk_core, so there it is timed
# like any other input.
if {$clk_port eq "clk_core"} {
  set_false_path -from [get_ports $rst_port]
}
