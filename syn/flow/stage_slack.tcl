# Slack by corner of a layout step, on its own (make pnr-slack)
source $::env(SCRIPTS_DIR)/load.tcl
set corner_slack_stage $::env(GR_SLACK_STAGE)
if {$corner_slack_stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
} elseif {$corner_slack_stage eq "cts"} {
  # A unit that stops in global routing still has its placement after clock tree synthesis.
  load_design 4_cts.odb 4_cts.sdc
  estimate_parasitics -placement
} else {
  error "GR_SLACK_STAGE must be final or cts"
}
set_propagated_clock [all_clocks]
source $::env(GR_FLOW_DIR)/corner_slack.tcl
