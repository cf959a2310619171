# Unit layout checks

set report_file [file join $::env(REPORTS_DIR) 6_unit_checks.rpt]
set report [open $report_file w]
set block [ord::get_db_block]

# Count cells and macros; fill, tap and other physical-only cells are left out
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# Asynchronous pins that carry a timed path, to show that the reset exception was taken back.
# A pin held by a tie cell (the set pin of a register with reset) has no path to time.
proc tied_pin {pin} {
  foreach net [get_nets -quiet -of_objects $pin] {
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      if {[string match "TIE*" [get_property [get_cells -of_objects $driver] ref_name]]} {
        return 1
      }
    }
  }
  return 0
}

set async_pins [all_registers -async_pins]
set timed 0
set tied 0
foreach pin $async_pins {
  set slack [get_property $pin slack_max]
  if {$slack ne "" && [string is double -strict $slack] && abs($slack) < 1e20} {
    incr timed
  } elseif {[tied_pin $pin]} {
    incr tied
  }
}
puts $report "async_pins [llength $async_pins] timed $timed tied $tied"
if {[llength $async_pins] > 0} {
  report_checks -path_delay min_max -to $async_pins \
    > [file join $::env(REPORTS_DIR) 6_reset_paths.rpt]
}

# Find the worst path to every failing endpoint of one check at one corner. The flow sources this
# hook inside a procedure, so the procedures below take no global variables.
proc failing_ends {delay corner} {
  set path_limit 1000000
  set ends [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
    -group_path_count $path_limit -endpoint_path_count 1]
  if {[llength $ends] >= $path_limit} {
    error "unit_report.tcl: $path_limit or more $delay paths at $corner, the count would be cut short"
  }
  set failing [dict create]
  foreach end $ends {
    set slack [get_property $end slack]
    if {$slack < 0} {
      dict set failing [get_full_name [get_property $end endpoint]] $slack
    }
  }
  return $failing
}

# Name the kind of a path from its ends. A port name holds no slash, and a macro counts as a
# register.
proc path_kind {start end} {
  set from [expr {[string first / $start] < 0 ? "in" : "reg"}]
  set to [expr {[string first / $end] < 0 ? "out" : "reg"}]
  return "$from-$to"
}

# Measure the clock arrival at every register and macro clock pin. The pin arrivals hold the
# latest time over the corners and the earliest, so the flow's own corner (the slow one) takes the
# late arrival and the fast corner the early one.
proc clock_insertion {late} {
  set property [expr {$late ? "arrival_max_rise" : "arrival_min_rise"}]
  set total 0.0
  set count 0
  set least 1e30
  set most -1e30
  foreach pin [all_registers -clock_pins] {
    set arrival [get_property $pin $property]
    if {$arrival eq "" || ![string is double -strict $arrival] || abs($arrival) >= 1e20} {
      continue
    }
    set total [expr {$total + $arrival}]
    incr count
    set least [expr {min($least, $arrival)}]
    set most [expr {max($most, $arrival)}]
  }
  if {$count == 0} {
    error "unit_report.tcl: no register clock pin has a clock arrival"
  }
  return [list $least [expr {$total / $count}] $most $count]
}

# Report each check at each corner with the extracted parasitics: worst slack, failing endpoints,
# total negative slack and the worst paths to distinct endpoints
set paths_file [file join $::env(REPORTS_DIR) 6_unit_paths.rpt]
set paths [open $paths_file w]
set worst_count 30
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set failing [failing_ends $delay $corner]
    puts $report "${check}_slack $corner [format %.6g [worst_slack -$delay -corner $corner]]"
    puts $report "${check}_failing $corner [dict size $failing]"
    puts $report "${check}_tns $corner [format %.6g [total_negative_slack -$delay -corner $corner]]"

    puts $paths "$check $corner: worst $worst_count endpoints, [dict size $failing] failing"
    puts $paths [format "  %10s  %-7s  %s" slack kind "start -> end"]
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count $worst_count -endpoint_path_count 1 -sort_by_slack]
    set rows {}
    foreach end $ends {
      set start [get_full_name [get_property $end startpoint]]
      set stop [get_full_name [get_property $end endpoint]]
      lappend rows [list [get_property $end slack] [path_kind $start $stop] $start $stop]
    }
    foreach row [lrange [lsort -real -index 0 $rows] 0 [expr {$worst_count - 1}]] {
      lassign $row slack kind start stop
      puts $paths [format "  %10.2f  %-7s  %s -> %s" $slack $kind $start $stop]
    }
    puts $paths ""
  }
  lassign [clock_insertion [expr {$corner eq $::env(CORNER)}]] least mean most count
  puts $report [format "clock_insertion %s %.6g %.6g %.6g %d" $corner $least $mean $most $count]
}
close $paths
close $report
puts "unit_report.tcl: wrote $report_file and $paths_file"
