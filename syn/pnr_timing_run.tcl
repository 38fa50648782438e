source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# The ports take the delays that syn/constraint.sdc sets now, which can differ from those the
# unit was laid out with. The reset cut of that file is lifted again, as in the layout.
read_sdc $::env(SDC_FILE)
unset_path_exceptions -setup -hold -from [get_ports {i_rst_n}]
set_propagated_clock [all_clocks]

source $::env(POST_FINAL_REPORT_TCL)
