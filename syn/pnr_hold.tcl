# Sourced before clock tree synthesis and before global routing, where the flow repairs hold.
# The flow stops at 20 % added buffers. The limit is raised to the tool's maximum so that the
# hold repair of a unit with many ports straight at flops, each padded for the port skew, is
# not cut off before hold is met.
if {[info procs tnb_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper tnb_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    tnb_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
