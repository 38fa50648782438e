# Sourced before clock tree synthesis and before global routing, where the flow repairs hold.
# Every port path into a flop needs padding, because the ports have a minimum delay of 0 and
# the clock tree adds 150 to 220 ps at the slow corner. With BUFx2 alone the flow stops at its
# limit of 20 % added buffers, and tnb_egr still fails hold at the tool's maximum of 100 %.
# The limit is raised to 100 % and the platform's hold buffers (HB1xp67 to HB4xp67), which
# the platform keeps out of use with every other xp cell, are allowed during repair.
if {[info procs tnb_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper tnb_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    unset_dont_use [get_lib_cells {HB*xp67_ASAP7_75t_R}]
    tnb_flow_repair_timing_helper -max_buffer_percent 100 {*}$args
    set_dont_use [get_lib_cells {HB*xp67_ASAP7_75t_R}]
  }
}
