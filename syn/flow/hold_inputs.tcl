source $::env(GR_FLOW_DIR)/repair_limit.tcl

# PATHS FROM PORTS INTO MACROS

# Every SRAM macro input that an input port drives with less than GR_HOLD_INPUT_SLACK of hold
# slack after clock tree synthesis gets a delay cell. In the context queue the slow-corner hold
# slack on such pins fell by up to 0.42 ns between global routing and the routed layout, more than
# the 0.2 ns margin of the repair. The cells are marked dont_touch, so that later repairs keep
# them.
set block [ord::get_db_block]
set target $::env(GR_HOLD_INPUT_SLACK)
set delay_cell $::env(GR_HOLD_INPUT_CELL)
set_propagated_clock [all_clocks]
estimate_parasitics -placement

set pins {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  foreach term [$inst getITerms] {
    set net [$term getNet]
    if {$net eq "NULL" || ![$term isInputSignal]} {
      continue
    }
    set pin [get_pins [$inst getName]/[[$term getMTerm] getName]]
    set slack [get_property $pin slack_min]
    if {$slack >= $target} {
      continue
    }
    set path [find_timing_paths -to $pin -path_delay min]
    if {[llength $path] == 0} {
      continue
    }
    set start [get_property [lindex $path 0] startpoint]
    if {[get_property $start is_port]} {
      lappend pins [list $term $net]
    }
  }
}

# DELAY CELLS

set count 0
foreach entry $pins {
  lassign $entry term net
  set location [$term getAvgXY]
  set dbu [$block getDbUnitsPerMicron]
  set x [expr {double([lindex $location 1]) / $dbu}]
  set y [expr {double([lindex $location 2]) / $dbu}]
  set pin [get_pins [[$term getInst] getName]/[[$term getMTerm] getName]]
  set name gr_hold_input_$count
  insert_buffer -buffer_cell $delay_cell -load_pins $pin -location [list $x $y] -buffer_name $name
  set_dont_touch [get_cells $name]
  incr count
}
puts "Hold delay cells on port inputs of macros: $count"
detailed_placement
