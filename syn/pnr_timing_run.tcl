source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# The port clock takes the latency that syn/constraint.sdc has now, which can differ from the
# one the unit was laid out with
set sdc_handle [open $::env(SDC_FILE) r]
set sdc_text [read $sdc_handle]
close $sdc_handle
foreach bound {min max} {
  if {![regexp -line "^set port_latency_$bound (\[0-9.\]+)" $sdc_text - latency]} {
    error "no port_latency_$bound in $::env(SDC_FILE)"
  }
  set_clock_latency -source -$bound $latency [get_clocks port_clk]
}

source $::env(POST_FINAL_REPORT_TCL)
