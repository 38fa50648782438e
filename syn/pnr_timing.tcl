# Sourced at the end of the flow's finish stage, with the extracted parasitics loaded and
# the clock propagated. The stage's own report gives the worst slack over both corners only.
set tnb_report $::env(REPORTS_DIR)/tnb_pnr_timing.txt
set tnb_paths $::env(REPORTS_DIR)/tnb_pnr_paths.rpt
set tnb_handle [open $tnb_report w]

# SLACK BY CORNER
file delete $tnb_paths
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay \
                 -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
      error "no $check path at corner $corner"
    }

    # One path comes back for each path group
    set slack inf
    foreach path $paths {
      set slack [expr {min($slack, [get_property $path slack])}]
    }
    set failing [llength [find_timing_paths -corner $corner -path_delay $delay \
                            -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0]]
    puts $tnb_handle [format "slack %s %s %.1f failing %d" $corner $check $slack $failing]
    report_checks -corner $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -format end >> $tnb_paths
    report_checks -corner $corner -path_delay $delay -digits 1 >> $tnb_paths
  }
}

# RESET
# The synthesis SDC cuts the reset, so a path from it shows that the cut was lifted.
set reset_paths [find_timing_paths -corner WC -path_delay max -from [get_ports i_rst_n] \
                   -group_path_count 1 -endpoint_path_count 1]
if {[llength $reset_paths] == 0} {
  puts $tnb_handle "reset timed no"
} else {
  set slack inf
  foreach path $reset_paths {
    set slack [expr {min($slack, [get_property $path slack])}]
  }
  puts $tnb_handle [format "reset timed yes %.1f" $slack]
}

# PORT SKEW
# Read back from the constraints in force, so the table can tell which SDC timed the unit
set sdc_copy $::env(REPORTS_DIR)/tnb_pnr_timing.sdc
write_sdc $sdc_copy
set sdc_handle [open $sdc_copy r]
set sdc_text [read $sdc_handle]
close $sdc_handle
file delete $sdc_copy
if {![regexp -line {^set_input_delay (\S+) -clock \[get_clocks \{i_clk\}\] -min -add_delay -reference_pin \[get_pins \{(\S+)\}\]} \
        $sdc_text - input_min reference]} {
  error "no minimum input delay on the reference flop in the constraints"
}
# Each port takes half of the skew
puts $tnb_handle [format "port skew %.1f reference %s" [expr {-2 * $input_min}] $reference]

# ROUTING
puts $tnb_handle "routed [expr {[design_is_routed] ? {yes} : {no}}]"
puts $tnb_handle [format "clock %.1f" [get_property [get_clocks i_clk] period]]
close $tnb_handle
