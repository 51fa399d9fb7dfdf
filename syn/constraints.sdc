set clock_period 2500 ;# ps, the time unit of the ASAP7 libraries
set port_delay_max [expr {0.2 * $clock_period}]
set port_delay_min 50

# CLOCK
# A block without a clock port gets a virtual clk, so that its ports are
# still timed against the period.
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $clock_period $clock_ports
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT REFERENCE
# A unit laid out alone stands for one inside the top, where its inputs are launched and its
# outputs captured by registers on the same clock tree. The port delays are therefore taken from
# the clock pin of one of the unit's own registers (the first by name), which carries the
# propagated insertion of each corner and each of min and max once the tree is built, and the
# ideal edge before it. A latency on a virtual clock would hold one value for both corners, whose
# insertions differ by a third or more.
set reference_options {}
set clock_pins [all_registers -clock_pins]
if {[llength $clock_ports] > 0 && [llength $clock_pins] > 0} {
  set clock_pin_names [lsort [lmap pin $clock_pins {get_full_name $pin}]]
  set reference_options [list -reference_pin [get_pins [lindex $clock_pin_names 0]]]
}

# PORTS
# rst_n is budgeted like a data input, so recovery at the register reset pins
# is timed as a data path. The reset net stays unbuffered until placement.
set data_inputs [delete_from_list [all_inputs] $clock_ports]
set_input_delay -clock clk {*}$reference_options -max $port_delay_max $data_inputs
set_input_delay -clock clk {*}$reference_options -min $port_delay_min $data_inputs
set_output_delay -clock clk {*}$reference_options -max $port_delay_max [all_outputs]
set_output_delay -clock clk {*}$reference_options -min $port_delay_min [all_outputs]
