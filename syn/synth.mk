# SYNTHESIS AND LAYOUT
# The OpenROAD flow runs from its own Makefile in FLOW_HOME, with its run folder in
# build/syn. Yosys's abc hangs with a long TMPDIR, so the flow always gets /tmp.
SYN_DIR := $(abspath $(BUILD)/syn)
SYN_CONFIG := $(abspath syn/config.mk)
SYN_NAME := tnb
SYN_REPORTS := $(SYN_DIR)/reports/asap7/$(SYN_NAME)/base
SYN_UNITS := u_rx_a u_rx_b u_xlat_a u_xlat_b u_ord_ab u_ord_ba u_npt_ab u_npt_ba u_cfg_a u_cfg_b u_egr_a u_egr_b u_cont u_msg_a u_msg_b
SYN_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(SYN_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(or $(JOBS),2)

# The full design is past the size that routes on one machine, so layout runs unit by unit.
# A unit past PNR_CELL_LIMIT cells after synthesis is laid out only at the reduced size
# that PNR_PARAMS_<unit> sets through its parameters (pairs of name and value). A unit still
# past the limit there is laid out by its submodules, which PNR_DESIGNS names in its place.
PNR_DESIGNS ?= tnb_rx tnb_xlat tnb_ord tnb_npt_tags tnb_npt_buf tnb_npt_emit tnb_npt_emit_data \
	tnb_cfg tnb_egr tnb_cont tnb_msg
PNR_CELL_LIMIT ?= 40000
PNR_PARAMS_tnb_ord ?= P_HDR_DEPTH 16 NP_DEPTH 16 CPL_DEPTH 32 ARRIVAL_W 6
# Eight tags are the fewest that tnb_npt takes, and it is still past the limit there. Its pieces
# take the sizes that it passes them. Its own registered idle and event gates are in no piece.
PNR_PARAMS_tnb_npt ?= TAGS 8 TAG_W 3 SHORT_TAGS 2
PNR_PARAMS_tnb_npt_tags ?= TAGS 8 TAG_W 3 SHORT_TAGS 2
PNR_PARAMS_tnb_npt_buf ?= TAGS 8 TAG_W 3
PNR_PARAMS_tnb_npt_emit ?= TAGS 8 TAG_W 3
PNR_PARAMS_tnb_npt_emit_data ?= TAGS 8 TAG_W 3
# The last flow stage of make pnr-unit-<unit> (cts to read the insertion delay only, synth to
# read the size only)
PNR_STAGE ?= finish

.PHONY: synth synth-timing pnr pnr-report pnr-timing pnr-latency syn-flow-check

syn-flow-check:
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  || { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

$(SYN_DIR):
	@mkdir -p $@

$(SYN_DIR)/timing.tcl: syn/synth.mk | $(SYN_DIR)
	$(file >$@,$(value SYN_TIMING_TCL))

# Synthesis of the full design, then setup timing at the slow corner by unit
synth: syn-flow-check | $(SYN_DIR)
	@start=$$(date +%s); \
	$(SYN_FLOW) synth > $(SYN_DIR)/synth.log 2>&1 \
	  || { tail -n 40 $(SYN_DIR)/synth.log; echo "synth: FAILED ($(SYN_DIR)/synth.log)"; exit 1; }; \
	echo "synth: flow synthesis step took $$(( $$(date +%s) - start )) s"
	@$(MAKE) --no-print-directory synth-timing

# The timing alone, on the netlist that make synth left
synth-timing: syn-flow-check $(SYN_DIR)/timing.tcl
	@start=$$(date +%s); rm -f $(SYN_REPORTS)/tnb_timing_*; \
	TNB_UNITS="$(SYN_UNITS)" TNB_REPORTS=$(SYN_REPORTS) \
	  $(SYN_FLOW) run RUN_SCRIPT=$(SYN_DIR)/timing.tcl RUN_LOG_NAME_STEM=tnb_timing \
	  > $(SYN_DIR)/timing.log 2>&1 \
	  || { tail -n 40 $(SYN_DIR)/timing.log; echo "synth: timing FAILED to run ($(SYN_DIR)/timing.log)"; exit 1; }; \
	echo "synth: timing took $$(( $$(date +%s) - start )) s"
	@cat $(SYN_REPORTS)/tnb_timing_summary.txt
	@echo "synth: paths in $(SYN_REPORTS)/tnb_timing_wc.rpt"
	@[ "$$(cat $(SYN_REPORTS)/tnb_timing_status)" = passed ]

# Layout of each unit through the finish stage, outside CI, then the table of figures. A
# unit that fails does not stop the others, and the table fails on its missing figures.
pnr: syn-flow-check | $(SYN_DIR)
	@status=0; \
	for design in $(PNR_DESIGNS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$design || status=1; \
	done; \
	$(PYTHON) syn/pnr_report.py $(SYN_DIR) $(PNR_DESIGNS) && exit $$status

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(SYN_DIR) $(PNR_DESIGNS)

# The timing by corner again, on units whose finish stage has already run
pnr-timing: syn-flow-check
	@for design in $(PNR_DESIGNS); do \
	  $(call PNR_FLOW,$$design) run RUN_SCRIPT=$(abspath syn/pnr_timing_run.tcl) \
	    RUN_LOG_NAME_STEM=tnb_pnr_timing > $(SYN_DIR)/pnr_timing_$$design.log 2>&1 \
	    || { echo "pnr-timing $$design: FAILED ($(SYN_DIR)/pnr_timing_$$design.log)"; exit 1; }; \
	done

# Clock tree insertion delay of each unit after its clock tree synthesis, at both corners,
# from which the port skew of the SDC was taken
pnr-latency: syn-flow-check
	@status=0; \
	for design in $(PNR_DESIGNS); do \
	  file=$(SYN_DIR)/pnr_latency_$$design.txt; rm -f $$file; \
	  TNB_LATENCY_FILE=$$file $(call PNR_FLOW,$$design) run RUN_SCRIPT=$(abspath syn/pnr_latency.tcl) \
	    RUN_LOG_NAME_STEM=tnb_pnr_latency > $(SYN_DIR)/pnr_latency_$$design.log 2>&1 \
	    && cat $$file \
	    || { echo "pnr-latency $$design: FAILED ($(SYN_DIR)/pnr_latency_$$design.log)"; status=1; }; \
	done; \
	exit $$status

# The reset is cut in the synthesis SDC because its net is unbuffered until placement. The
# cut is lifted in the floorplan SDC, which every later stage reads, so the reset is timed
# from placement on.
PNR_FLOW = $(SYN_FLOW) DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) \
	$(if $(PNR_PARAMS_$(1)),VERILOG_TOP_PARAMS='$(PNR_PARAMS_$(1))')
PNR_LIFT := unset_path_exceptions -setup -hold -from [get_ports {i_rst_n}]

pnr-unit-%: syn-flow-check | $(SYN_DIR)
	@echo "pnr $*$(if $(PNR_PARAMS_$*), at $(PNR_PARAMS_$*))"
	@log=$(SYN_DIR)/pnr_$*.log; \
	$(call PNR_FLOW,$*) synth > $$log 2>&1 \
	  || { echo "pnr $*: synthesis FAILED ($$log)"; exit 1; }; \
	cells=$$(awk '/ cells$$/ {count = $$1} END {print count}' \
	  $(SYN_DIR)/reports/asap7/$*/base/synth_stat.txt); \
	[ -n "$$cells" ] || { echo "pnr $*: no cell count in synth_stat.txt"; exit 1; }; \
	echo "pnr $*: $$cells cells after synthesis"; \
	[ "$(PNR_STAGE)" != synth ] || exit 0; \
	[ $$cells -le $(PNR_CELL_LIMIT) ] \
	  || { echo "pnr $*: FAILED, past $(PNR_CELL_LIMIT) cells, and PNR_PARAMS_$* sets no smaller size"; exit 1; }; \
	$(call PNR_FLOW,$*) floorplan >> $$log 2>&1 \
	  || { echo "pnr $*: floorplan FAILED ($$log)"; exit 1; }; \
	sdc=$(SYN_DIR)/results/asap7/$*/base/2_floorplan.sdc; \
	grep -qxF '$(PNR_LIFT)' $$sdc || echo '$(PNR_LIFT)' >> $$sdc; \
	$(call PNR_FLOW,$*) $(PNR_STAGE) >> $$log 2>&1 \
	  || { echo "pnr $*: FAILED ($$log)"; exit 1; }

# TIMING SCRIPT
# Run inside the flow's OpenROAD with its corners loaded. Registers are attributed to a
# unit by the instance path that flattening keeps in their names. A register that
# synthesis left without a name takes the unit of the worst endpoint it drives.
define SYN_TIMING_TCL
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set units $::env(TNB_UNITS)
set corner WC
set reports $::env(TNB_REPORTS)
set report $reports/tnb_timing_wc.rpt
set summary_file $reports/tnb_timing_summary.txt

proc unit_of_name {name} {
  foreach unit $::units {
    if {[string match "$unit.*" $name]} {
      return $unit
    }
  }
  return ""
}

proc cell_name {pin} {
  return [get_full_name [$pin instance]]
}

# UNITS OF THE REGISTERS
foreach unit $units {
  set members($unit) {}
}
set members(top) {}
set unnamed {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set unit [unit_of_name $name]
  if {$unit eq ""} {
    set unit top
    foreach path [find_timing_paths -corner $corner -path_delay max -from $cell \
                    -group_path_count 1 -endpoint_path_count 1] {
      set found [unit_of_name [get_full_name [get_property $path endpoint]]]
      if {$found ne ""} {
        set unit $found
      }
    }
    lappend unnamed "$name -> $unit"
  }
  lappend members($unit) $cell
}
foreach unit $units {
  if {[llength $members($unit)] == 0} {
    error "no register of $unit in the netlist, so its paths cannot be attributed"
  }
}

# CELLS AND AREA
set cells 0
set area 0.0
set macros 0
set macro_area 0.0
foreach instance [get_cells *] {
  set library_cell [get_lib_cells -of_objects $instance]
  set cell_area [get_property $library_cell area]
  incr cells
  set area [expr {$area + $cell_area}]
  if {[string match fake* [get_name $library_cell]]} {
    incr macros
    set macro_area [expr {$macro_area + $cell_area}]
  }
}

# PATH GROUPS
set groups {}
foreach unit [concat $units top] {
  if {[llength $members($unit)] > 0} {
    group_path -name $unit -to $members($unit)
    lappend groups $unit
  }
}
group_path -name outputs -to [all_outputs]
lappend groups outputs

# SUMMARY
set lines {}
lappend lines [format "%-9s %9s %8s %9s %6s  %s" unit registers failing "slack/ps" cells "worst path"]
set status passed
set worst_slack inf
set total_negative 0.0
foreach group $groups {
  set registers [expr {$group eq "outputs" ? [llength [all_outputs]] : [llength $members($group)]}]
  set failing 0
  foreach path [find_timing_paths -corner $corner -path_delay max -path_group $group \
                  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0] {
    incr failing
    set total_negative [expr {$total_negative + [get_property $path slack]}]
  }
  set worst [find_timing_paths -corner $corner -path_delay max -path_group $group \
               -group_path_count 1 -endpoint_path_count 1]
  if {[llength $worst] == 0} {
    lappend lines [format "%-9s %9d %8d %9s %6s  %s" $group $registers $failing - - "no constrained path"]
    continue
  }
  set path [lindex $worst 0]
  set slack [get_property $path slack]
  if {$worst_slack eq "inf" || $slack < $worst_slack} {
    set worst_slack $slack
  }
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  set ends [list [cell_name $start] [cell_name $end] ""]
  set logic {}
  foreach point [get_property $path points] {
    set cell [cell_name [get_property $point pin]]
    if {[lsearch -exact $ends $cell] < 0} {
      lappend logic $cell
    }
  }
  set depth [llength [lsort -unique $logic]]
  if {$failing > 0} {
    set status failed
  }
  lappend lines [format "%-9s %9d %8d %9.1f %6d  %s -> %s" $group $registers $failing $slack $depth \
                   [get_full_name $start] [get_full_name $end]]
}
set handle [open $summary_file w]
puts $handle [format "%d cells (%d macros), area %.1f um2 (macros %.1f um2)" $cells $macros $area $macro_area]
puts $handle "setup at corner $corner, clock i_clk [format %.0f [get_property [get_clocks i_clk] period]] ps, no wire parasitics"
puts $handle [join $lines "\n"]
puts $handle [format "worst slack %.1f ps, total negative slack %.1f ps" $worst_slack $total_negative]
puts $handle "registers without a name, attributed by fanout: [llength $unnamed]"
close $handle

# INPUT PORT PATHS
# The worst path from an input port by slack, and the deepest among the worst path of every
# endpoint that an input reaches, both with their cell count
proc path_cells {path} {
  set ends [list [cell_name [get_property $path startpoint]] [cell_name [get_property $path endpoint]] ""]
  set logic {}
  foreach point [get_property $path points] {
    set cell [cell_name [get_property $point pin]]
    if {[lsearch -exact $ends $cell] < 0} {
      lappend logic $cell
    }
  }
  return [llength [lsort -unique $logic]]
}
set input_paths [find_timing_paths -corner $corner -path_delay max -from [all_inputs -no_clocks] \
                   -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
if {[llength $input_paths] == 0} {
  error "no path from an input port"
}
set worst_input [lindex $input_paths 0]
set deepest_input $worst_input
set deepest_cells [path_cells $worst_input]
foreach path $input_paths {
  set count [path_cells $path]
  if {$count > $deepest_cells} {
    set deepest_input $path
    set deepest_cells $count
  }
}
# Path ends do not outlive the next search, so the deepest path's ends are kept as pins
set deepest_from [get_property $deepest_input startpoint]
set deepest_to [get_property $deepest_input endpoint]
set handle [open $summary_file a]
foreach {label path} [list "worst input path" $worst_input "deepest input path" $deepest_input] {
  puts $handle [format "%s: %.1f ps, %d cells, %s -> %s (of %d endpoints from inputs)" $label \
                  [get_property $path slack] [path_cells $path] [get_full_name [get_property $path startpoint]] \
                  [get_full_name [get_property $path endpoint]] [llength $input_paths]]
}
close $handle

# PATHS BY UNIT
report_checks -corner $corner -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $report
report_checks -corner $corner -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
report_checks -corner $corner -path_delay max -from [all_inputs -no_clocks] -group_path_count 1 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
report_checks -corner $corner -path_delay max -to $deepest_to -from $deepest_from -digits 1 >> $report

# CHECKS
set handle [open $report a]
puts $handle "\nRegisters without a name, with the unit they are attributed to"
foreach line $unnamed {
  puts $handle "  $line"
}
puts $handle "\nConstraint check with the reset cut"
close $handle
check_setup -verbose >> $report
set handle [open $report a]
puts $handle "\nSlew, capacitance and fanout limit violators (none when empty)"
close $handle
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report

# RESET WITH THE CUT LIFTED
# Every endpoint must be constrained once the cut is gone. The reset paths are listed for
# information only, because the reset net is buffered again at placement.
unset_path_exceptions -setup -hold -from [get_ports i_rst_n]
set handle [open $report a]
puts $handle "\nConstraint check with the reset cut lifted"
close $handle
set constrained [check_setup -verbose >> $report]
if {!$constrained} {
  set status failed
}
set handle [open $summary_file a]
puts $handle "every endpoint constrained with the reset cut lifted: [expr {$constrained ? {yes} : {no}}]"
close $handle
set handle [open $report a]
puts $handle "\nReset paths with the reset cut lifted (information only)"
close $handle
report_checks -corner $corner -path_delay max -from [get_ports i_rst_n] -group_path_count 5 \
  -endpoint_path_count 1 -format end >> $report

set handle [open $reports/tnb_timing_status w]
puts $handle $status
close $handle
endef
