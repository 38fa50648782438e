# CLOCK
set clk_name i_clk
set clk_period 1739

create_clock -name $clk_name -period $clk_period [get_ports i_clk]

# PORT DELAYS
# Both controllers and every other unit clock their port flops from the same balanced tree as
# the unit being timed. Every port delay therefore refers to the clock arrival at one flop of
# the unit, the first by name, which the flow propagates at each corner once the tree is
# built. Two flops of the design are taken to be clocked at most port_skew apart, the largest
# spread between the earliest and the latest flop of one unit at one corner that make
# pnr-latency measured (59.6 ps, tnb_cfg at WC). A path between two units crosses a port of
# each, so each port takes half of that skew.
set port_skew 60
set reference_names {}
foreach clock_pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [$clock_pin instance] ref_name]]} {
    lappend reference_names [get_full_name $clock_pin]
  }
}
set reference_pin [get_pins [lindex [lsort $reference_names] 0]]

# The controller's clock-to-output or setup time and the wiring take 20 % of the period
# beyond the skew, and the rest belongs to the bridge.
set io_max [expr {round(0.2 * $clk_period) + $port_skew / 2}]
set io_min [expr {-$port_skew / 2}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock $clk_name -reference_pin $reference_pin -max $io_max $data_inputs
set_input_delay -clock $clk_name -reference_pin $reference_pin -min $io_min $data_inputs
set_output_delay -clock $clk_name -reference_pin $reference_pin -max $io_max [all_outputs]
set_output_delay -clock $clk_name -reference_pin $reference_pin -min $io_min [all_outputs]

# RESET
# The synchronous reset reaches every control flop, the RAM write enables and the port
# handshake gates, and its net is buffered for that load only at placement. Its paths are
# cut until then, and the pnr target lifts the cut in the floorplan SDC.
set_false_path -from [get_ports i_rst_n]
