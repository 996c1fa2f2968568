set corner_slack_stage final
source $::env(GR_FLOW_DIR)/corner_slack.tcl
