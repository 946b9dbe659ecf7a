# Writes 6_corners.rpt of a finished layout without running any stage again:
# laypnr reads the final database and constraints with the corners of the
# flow, takes the wires from the extraction of the final report, and sources
# the same report hook (POST_FINAL_REPORT_TCL) as the end of a layout.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
# Time the design once here, so that the library warnings of the first
# update go to the log and not into the report
report_worst_slack -max
source $::env(POST_FINAL_REPORT_TCL)
