# CLOCK
set clk_name i_clk
set clk_period 1739

create_clock -name $clk_name -period $clk_period [get_ports i_clk]

# PORT DELAYS
# Both controllers launch and capture the ports in flops on the same clock tree as the
# bridge, so every port delay refers to the virtual clock port_clk. Its source latency is
# the range of the bridge's own clock tree insertion delays over every unit. OpenSTA takes
# no corner for a latency and the flow reads one SDC for both corners, so the range spans
# both corners. Figures from make pnr-latency after the cts stage of each unit, on the
# RTL of commit 86bc774.
set port_clk_name port_clk
set port_latency_min 73.3 ;# tnb_cont, cts, BC, earliest sink
set port_latency_max 324.5 ;# tnb_cfg, cts, WC, latest sink

create_clock -name $port_clk_name -period $clk_period
set_clock_latency -source -min $port_latency_min [get_clocks $port_clk_name]
set_clock_latency -source -max $port_latency_max [get_clocks $port_clk_name]

# The controller's clock-to-output or setup time and the wiring take 20 % of the period
# beyond the latency, and the rest belongs to the bridge.
set io_max [expr {round(0.2 * $clk_period)}]
set io_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock $port_clk_name -max $io_max $data_inputs
set_input_delay -clock $port_clk_name -min $io_min $data_inputs
set_output_delay -clock $port_clk_name -max $io_max [all_outputs]
set_output_delay -clock $port_clk_name -min $io_min [all_outputs]

# RESET
# The synchronous reset reaches every control flop, the RAM write enables and the port
# handshake gates, and its net is buffered for that load only at placement. Its paths are
# cut until then, and the pnr target lifts the cut in the floorplan SDC.
set_false_path -from [get_ports i_rst_n]
