set top $::env(DESIGN_NAME)
set netlist $::env(TIMING_NETLIST)
set sdc $::env(TIMING_SDC)
set report $::env(TIMING_REPORT)
set fanout_limit $::env(TIMING_FANOUT_LIMIT)
set slack_limit $::env(TIMING_SLACK_LIMIT)
set unit_count $::env(TIMING_UNITS)
set broadcast_limit $::env(TIMING_BROADCAST_LIMIT)
set slew_limit $::env(TIMING_SLEW_LIMIT)
set wire_load $::env(TIMING_WIRE_LOAD)
set path_report $report.paths.rpt
set pass_limit 4

proc fail {message} {
  puts "ERROR: $message"
  exit 1
}

# LOAD
foreach file [list $netlist $sdc {*}$::env(TIMING_LIBS)] {
  if {![file isfile $file]} {
    fail "$file not found"
  }
}
if {[llength $::env(TIMING_LIBS)] == 0} {
  fail "no liberty file given"
}
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
if {![link_design -no_black_boxes $top]} {
  fail "$top does not link, a module or cell is missing"
}
read_sdc $sdc
if {[llength [all_clocks]] == 0} {
  fail "$sdc defines no clock"
}
if {$wire_load ne ""} {
  set_wire_load_model -name $wire_load
}

# Reset and enable nets are not buffered before placement, so only setup checks on data pins
# are timed. Recovery, removal and clock-gating checks wait for the placed design.
set sta_recovery_removal_checks_enabled 0
set sta_gated_clock_checks_enabled 0

# UNIT OF AN ENDPOINT
# Endpoints are grouped by the module that holds them, with generate indices folded so that
# the copies of one unit (every window, every bank) share a group.
proc unit_of {pin} {
  set instance [$pin instance]
  set parent [$instance parent]
  if {$parent eq "NULL" || $parent eq ""} {
    return "$::top (port)"
  }
  set path [get_full_name $parent]
  if {$path eq ""} {
    return "$::top (top)"
  }
  set module [lindex [split [get_property $parent ref_name] {$}] 0]
  regsub -all {\[[0-9]+\]} $path {[*]} path
  return "$module $path"
}

# STAGES OF ONE PATH
# Returns the cell count, the largest fanout and slew, the delay of every cell that drives
# more than fanout_limit loads or sees a slew above slew_limit, and the launching register
# output with its fanout.
proc path_stages {path} {
  set stages 0
  set largest_fanout 0
  set largest_slew 0.0
  set unbuffered_delay 0.0
  set launch ""
  set launch_fanout 0
  set points [get_property $path points]

  # The clock is ideal, so a register output arrives at its clock-to-output delay.
  set previous_arrival 0.0
  set previous_slew 0.0
  set first [get_property [lindex $points 0] pin]
  if {[get_property $first direction] ne "output"} {
    set points [lrange $points 1 end]
    set previous_arrival [get_property [lindex $points 0] arrival]
  }

  # The end point is a port or a register or macro input, never a cell output.
  foreach point [lrange $points 0 end-1] {
    set pin [get_property $point pin]
    set arrival [get_property $point arrival]
    set slew [get_property $pin slew_max]
    if {$slew > $largest_slew} {
      set largest_slew $slew
    }
    if {[get_property $pin direction] eq "output"} {
      set loads [llength [sta::net_load_pins [$pin net]]]
      if {$stages == 0 && $pin eq $first} {
        set launch $pin
        set launch_fanout $loads
      }
      incr stages
      if {$loads > $largest_fanout} {
        set largest_fanout $loads
      }
      if {$loads > $::fanout_limit || $previous_slew > $::slew_limit} {
        set unbuffered_delay [expr {$unbuffered_delay + $arrival - $previous_arrival}]
      }
    }
    set previous_arrival $arrival
    set previous_slew $slew
  }
  return [list $stages $largest_fanout $largest_slew $unbuffered_delay $launch $launch_fanout]
}

# ONE TIMING PASS
# Prints the totals, the units of every endpoint with slack below slack_limit and the worst
# path of the first units, and returns the register outputs that launch a listed path into
# more than broadcast_limit loads.
proc survey {pass} {
  global top slack_limit broadcast_limit unit_count path_report
  set worst [sta::worst_slack -max]
  set total [sta::total_negative_slack -max]
  set failing [sta::endpoint_violation_count max]
  set endpoints [sta::endpoint_count]

  # A path search frees the paths of the previous one, so every figure is read in this loop.
  set paths [find_timing_paths -path_delay max -sort_by_slack -endpoint_path_count 1 \
    -group_path_count $endpoints -slack_max $slack_limit]
  if {[llength $paths] == 0} {
    set paths [find_timing_paths -path_delay max -group_path_count 1]
  }
  if {[llength $paths] == 0} {
    fail "no constrained path in $top"
  }
  set units {}
  set broadcasts {}
  foreach path $paths {
    set end_pin [get_property $path endpoint]
    set unit [unit_of $end_pin]
    set slack [get_property $path slack]
    if {![info exists unit_endpoints($unit)]} {
      lappend units $unit
      set unit_endpoints($unit) 0
      set unit_tns($unit) 0.0
      set stages [path_stages $path]
      set unit_worst($unit) [list $slack [get_property $path startpoint] $end_pin {*}$stages]
      lassign $stages - - - - launch launch_fanout
      if {$launch_fanout > $broadcast_limit && [lsearch -exact $broadcasts $launch] < 0} {
        lappend broadcasts $launch
        set broadcast_fanout($launch) $launch_fanout
      }
    }
    incr unit_endpoints($unit)
    if {$slack < 0} {
      set unit_tns($unit) [expr {$unit_tns($unit) + $slack}]
    }
  }
  set listed [llength $paths]
  unset paths

  # Totals and units
  puts [format "Pass %d: WNS %.3f ns, TNS %.1f ns, worst slack %.3f ns, %d of %d endpoints\
    failing" $pass [expr {min($worst, 0.0)}] $total $worst $failing $endpoints]
  if {$worst < $slack_limit} {
    puts [format "Units of the %d endpoints with slack below %.2f ns:" $listed $slack_limit]
  } else {
    puts [format "No endpoint has slack below %.2f ns. Unit of the worst endpoint:" $slack_limit]
  }
  puts [format "  %-10s %-10s %-10s %s" "endpoints" "worst ns" "TNS ns" "unit"]
  foreach unit $units {
    puts [format "  %-10d %-10.3f %-10.1f %s" $unit_endpoints($unit) \
      [lindex $unit_worst($unit) 0] $unit_tns($unit) $unit]
  }

  foreach launch $broadcasts {
    puts [format "Register output %s drives %d loads." [get_full_name $launch] \
      $broadcast_fanout($launch)]
  }

  # Worst path of each unit
  puts [format "Worst path of the first %d units:" $unit_count]
  set file [open $path_report a]
  puts $file "Pass $pass\n"
  close $file
  foreach unit [lrange $units 0 [expr {$unit_count - 1}]] {
    lassign $unit_worst($unit) slack start end stages largest_fanout largest_slew \
      unbuffered_delay
    puts "  $unit"
    puts [format "    slack %.3f ns, %d cells, largest fanout %d, largest slew %.3f ns,\
      unbuffered delay %.3f ns" $slack $stages $largest_fanout $largest_slew $unbuffered_delay]
    puts "    from [get_full_name $start]"
    puts "    to   [get_full_name $end]"
    report_checks -path_delay max -from $start -to $end -fields {fanout cap slew} -digits 3 \
      >> $path_report
  }
  return $broadcasts
}

# PASSES
if {$wire_load eq ""} {
  set wires "no wire load"
} else {
  set wires "wire load model $wire_load"
}
puts "Checks: setup at the slow corner on register and macro data pins and on output ports,"
puts "with an ideal clock and $wires. Recovery, removal and clock-gating checks are off."
puts "Unbuffered delay is the delay of cells that drive more than $fanout_limit loads or see a"
puts "slew above $slew_limit ns. Each further pass treats register outputs that drive more than"
puts "$broadcast_limit loads as ideal, like the clock, because placement turns them into buffer"
puts "trees. Their arcs are disabled, so neither their paths nor their slew are timed."
file delete $path_report
set ideal {}
set pass 1
while {1} {
  set broadcasts [survey $pass]
  if {[llength $broadcasts] == 0 || $pass == $pass_limit} {
    break
  }
  foreach launch $broadcasts {
    set_disable_timing -to [get_property $launch lib_pin_name] [$launch instance]
    lappend ideal [get_full_name $launch]
  }
  puts "Ideal from pass [incr pass]: [join $ideal {, }]"
}
set file [open $path_report]
set reported [regexp -all -line {^Startpoint:} [read $file]]
close $file
if {$reported == 0} {
  fail "no path in $path_report"
}
puts "Path reports: $path_report"
