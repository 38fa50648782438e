# Run inside the flow's OpenROAD on a unit whose clock tree synthesis has run
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
set_propagated_clock [get_clocks i_clk]

set unit $::env(DESIGN_NICKNAME)
set handle [open $::env(TNB_LATENCY_FILE) w]

# INSERTION DELAY BY CORNER
# Only the rise section is read, because every register samples on the rising edge. Its
# min column is the earliest sink's latency at early timing and its max column the latest
# sink's at late timing.
foreach corner {WC BC} {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks i_clk] -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  set section [lindex [regexp -inline {rise -> rise(.*?)skew} $text] 1]
  set found [regexp -all -inline -line {^\s*(-?[0-9.]+)\s+network latency (\S+)$} $section]
  if {[llength $found] != 6} {
    close $handle
    error "cannot read the insertion delay of $unit at $corner from report_clock_latency:\n$text"
  }
  lassign $found - earliest earliest_pin - latest latest_pin
  puts $handle [format "%s cts %s min %.1f %s max %.1f %s" $unit $corner \
                  $earliest $earliest_pin $latest $latest_pin]
}
close $handle
