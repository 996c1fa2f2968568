# Worst slack by corner and check, with the parasitics of the step that sources it
if {![info exists corner_slack_stage]} {
  set corner_slack_stage grt
}
set stage $corner_slack_stage
set report [open $::env(REPORTS_DIR)/corner_slack_${stage}.rpt w]
foreach corner {slow fast} {
  foreach delay {max min} {
    set line [format "CORNER_SLACK %s %s %.3f" $corner $delay [sta::worst_slack -corner $corner -$delay]]
    puts $report $line
    puts $line
    report_checks -corner $corner -path_delay $delay -group_path_count 3 -fields {fanout} -digits 3 \
      > $::env(REPORTS_DIR)/corner_paths_${stage}_${corner}_${delay}.rpt
  }
}
close $report

# Signal nets with two or more terminals and no routed wire
if {$stage eq "final"} {
  set open_nets 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terminals > 1 && [$net getWire] eq "NULL"} {
      incr open_nets
    }
  }
  set report [open $::env(REPORTS_DIR)/corner_slack_${stage}.rpt a]
  puts $report "OPEN_NETS $open_nets"
  puts "OPEN_NETS $open_nets"
  close $report
}
