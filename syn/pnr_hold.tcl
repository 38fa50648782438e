# Sourced before clock tree synthesis and before global routing, where the flow repairs hold.
# The flow stops at 20 % added buffers, and tnb_cont needs more. Its own clock tree is much
# shorter than the latest flops of the larger units, which set the port clock's maximum
# latency, and its outputs come straight from flops, so every output path is padded.
if {[info procs tnb_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper tnb_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    tnb_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
  }
}
