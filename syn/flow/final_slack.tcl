# Slack by corner of a finished layout, after the final report or on its own (make pnr-slack)
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set corner_slack_stage final
source $::env(GR_FLOW_DIR)/corner_slack.tcl
