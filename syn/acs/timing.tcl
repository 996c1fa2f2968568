set top $::env(ACS_TOP)
set out $::env(ACS_OUT)
set loop_reg $::env(ACS_LOOP_REG)
set budget $::env(ACS_BUDGET)

read_liberty $::env(ACS_LIB)
read_verilog $out.v
link_design $top
create_clock -name clk -period $::env(ACS_PERIOD) [get_ports clk_i]
if {$::env(ACS_WIRE_LOAD) ne ""} {
  set_wire_load_model -name $::env(ACS_WIRE_LOAD)
}

# Ports carry no delays, so every timed path starts and ends at a register.
proc path_figures {path} {
  set points [get_property $path points]
  set launch [lindex $points 0]
  if {[get_property [get_property $launch pin] direction] eq "input"} {
    set launch [lindex $points 1]
  }
  set clock_to_q [get_property $launch arrival]
  set arrival [get_property [lindex $points end] arrival]
  return [list $clock_to_q [expr {$arrival - $clock_to_q}] [get_property $path slack]]
}

set loop_regs [get_cells -quiet "${loop_reg}*"]
if {[llength $loop_regs] == 0} {
  puts "ERROR: no loop register ${loop_reg} in $top"
  exit 2
}
# A path search frees the paths of the previous one, so each is read at once.
set loop_paths [find_timing_paths -path_delay max -from $loop_regs -to $loop_regs \
  -group_path_count 1]
if {[llength $loop_paths] == 0} {
  puts "ERROR: no path around ${loop_reg} in $top"
  exit 2
}
lassign [path_figures [lindex $loop_paths 0]] loop_clock_to_q loop_logic loop_slack

set all_paths [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $all_paths] == 0} {
  puts "ERROR: no register-to-register path timed in $top"
  exit 2
}
lassign [path_figures [lindex $all_paths 0]] worst_clock_to_q worst_logic worst_slack

report_checks -path_delay max -from $loop_regs -to $loop_regs -fields {fanout cap slew} \
  -digits 3 > $out.loop.rpt
report_checks -path_delay max -group_path_count 5 -digits 3 > $out.worst.rpt

puts [format "RESULT %s loop logic %.2f ns (budget %.2f ns) clock-to-q %.2f ns slack %.2f ns" \
  $::env(ACS_NAME) $loop_logic $budget $loop_clock_to_q $loop_slack]
puts [format "RESULT %s worst register-to-register logic %.2f ns slack %.2f ns" \
  $::env(ACS_NAME) $worst_logic $worst_slack]

if {$loop_logic > $budget || $worst_slack < 0} {
  exit 1
}
exit 0
