# Sign-off timing of a finished layout
source $::env(SCRIPTS_DIR)/util.tcl

# Load the routed layout with the current constraints and its extracted parasitics
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# Write the figures of each corner beside those of the flow
set corners_report 6_retime.rpt
source [file join [file dirname [info script]] corners.tcl]
