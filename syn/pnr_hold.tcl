# Sourced before clock tree synthesis and before global routing, where the flow repairs hold.
# The flow's repair stops at 20 % added buffers. Every port path into a flop needs about
# 130 ps of padding at the slow corner, because the ports have a minimum delay of 0 and the
# clock tree adds about 155 ps there, so the limit is raised to the tool's maximum of 100 %.
if {[info procs tnb_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper tnb_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    tnb_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
