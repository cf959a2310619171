# Block timing from the unit layouts

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "top_timing.tcl: $name is not set"
  }
  return [string trim $::env($name)]
}

set top [setting PNR_TOP]
set corner [setting PNR_TOP_CORNER]
set units [setting PNR_TOP_UNITS]
set unit_dir [setting PNR_TOP_BUILD]
set platform [setting PNR_TOP_PLATFORM]
set out_dir [setting PNR_TOP_OUT]
set path_count [setting PNR_TOP_PATH_COUNT]
file mkdir $out_dir
set data [open [file join $out_dir timing_$corner.txt] w]
puts $data "corner $corner"

# Libraries of this corner, cells and macros
define_corners $corner
foreach library [setting PNR_TOP_LIBS] {
  read_liberty -corner $corner $library
}

# Routed netlists of the units; a missing one becomes an empty box and fails the summary
set laid {}
foreach unit $units {
  set base [file join $unit_dir $unit layout results $platform kh_$unit base]
  set netlist [file join $base 6_final.v]
  set parasitics [file join $base 6_final.spef]
  if {[file isfile $netlist] && [file isfile $parasitics]} {
    read_verilog $netlist
    lappend laid $unit
    puts $data "unit $unit laid $base"
  } else {
    foreach file [list $netlist $parasitics] {
      if {![file isfile $file]} {
        puts $data "unit $unit missing $file"
        puts "top_timing.tcl: $unit has no layout: $file is missing"
      }
    }
  }
}

# Top level with the units as instances
read_verilog [setting PNR_TOP_NETLIST]
link_design $top
foreach unit $laid {
  set cells [llength [get_cells -quiet u_$unit/*]]
  if {$cells == 0} {
    error "top_timing.tcl: u_$unit is empty after the link"
  }
  puts $data "unit $unit linked $cells"
}

# Unit parasitics; the top-level wires between the units have none, because there is no top layout
foreach unit $laid {
  read_spef -path u_$unit [file join $unit_dir $unit layout results $platform kh_$unit base 6_final.spef]
}

# Block constraints, with the reset pins timed as the units are after clock tree synthesis
read_sdc [setting PNR_TOP_SDC]
source [setting PNR_TOP_RESET_TCL]
set_propagated_clock [all_clocks]

# Unit of a pin or port: a unit instance, the top-level cells, or a block port
proc pin_unit {pin} {
  set name [get_full_name $pin]
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  set instance [string range $name 0 [expr {$slash - 1}]]
  if {[string match u_* $instance] && [lsearch -exact $::units [string range $instance 2 end]] >= 0} {
    return [string range $instance 2 end]
  }
  return top
}

# Worst path per pair of start and end unit. Each search takes the worst endpoints of the paths
# that leave one unit, or that enter a unit from a block port.
proc report_crossings {mode check} {
  global data path_count laid
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set searches {}
  set unit_inputs {}
  foreach unit $laid {
    lappend searches [list -through [get_pins u_$unit/* -filter "direction == output"]]
    lappend unit_inputs {*}[get_pins u_$unit/* -filter "direction == input"]
  }
  lappend searches [list -from [all_inputs] -through $unit_inputs]
  set worst [dict create]
  set found 0
  foreach search $searches {
    set paths [find_timing_paths {*}$search -path_delay $delay -group_path_count $path_count \
      -endpoint_path_count 1]
    incr found [llength $paths]
    foreach path $paths {
      set start [get_property $path startpoint]
      set end [get_property $path endpoint]
      set key "[pin_unit $start] [pin_unit $end]"
      set slack [get_property $path slack]
      if {![dict exists $worst $key] || $slack < [lindex [dict get $worst $key] 0]} {
        dict set worst $key [list $slack [get_full_name $start] [get_full_name $end]]
      }
    }
  }
  dict for {key value} $worst {
    lassign $value slack start end
    puts $data "cross $mode $check $key [format %.2f $slack] $start $end"
  }
  puts $data "searched $mode $check $found"
}

# Worst data check through a cell of the top level. The top level holds no register, so every
# such path ends at a unit register or a block port.
proc report_glue {mode check glue_pins} {
  global data
  set delay [expr {$check eq "setup" ? "max" : "min"}]
  set paths [find_timing_paths -through $glue_pins -path_delay $delay -group_path_count 10 \
    -endpoint_path_count 1]
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < [lindex $worst 0]} {
      set worst [list $slack $path]
    }
  }
  if {$worst eq {}} {
    error "top_timing.tcl: no $check path through the top-level cells"
  }
  lassign $worst slack path
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]
  puts $data "glue $mode $check [pin_unit $start] [pin_unit $end] [format %.2f $slack]\
 [get_full_name $start] [get_full_name $end]"
}

# Leaf cells of the top level. kh_ifu holds only connections today, so the count is recorded and
# the paths through top-level cells are searched only when there are some.
set glue_pins {}
set glue_cells 0
foreach cell [get_cells *] {
  if {![string match u_* [get_full_name $cell]]} {
    incr glue_cells
    lappend glue_pins {*}[get_pins -of_objects $cell]
  }
}
puts $data "top_cells $glue_cells"

# Report one clock mode
proc report_mode {mode glue_pins} {
  global data out_dir corner
  puts "top_timing.tcl: $corner $mode"
  puts $data "slack $mode setup [format %.2f [worst_slack -max]]"
  puts $data "slack $mode hold [format %.2f [worst_slack -min]]"
  foreach check {setup hold} {
    report_crossings $mode $check
    if {[llength $glue_pins] > 0} {
      report_glue $mode $check $glue_pins
    }
  }
  set report [file join $out_dir paths_${corner}_$mode.rpt]
  report_checks -path_delay max -group_path_count 5 > $report
  report_checks -path_delay min -group_path_count 5 >> $report
}

# Mean clock insertion of each unit at its registers and macros
proc unit_insertion {unit} {
  set total 0.0
  set count 0
  set least 1e30
  set most -1e30
  foreach pin [get_pins -quiet u_$unit/*/* -filter "is_register_clock == 1"] {
    set arrival [get_property $pin arrival_max_rise]
    if {$arrival eq "" || ![string is double -strict $arrival]} {
      continue
    }
    set total [expr {$total + $arrival}]
    incr count
    set least [expr {min($least, $arrival)}]
    set most [expr {max($most, $arrival)}]
  }
  if {$count == 0} {
    error "top_timing.tcl: no clocked register pin in u_$unit"
  }
  return [list [expr {$total / $count}] $least $most $count]
}

# As laid out: every unit tree starts at the block clock port, with no top-level tree
report_mode propagated $glue_pins
set insertion [dict create]
foreach unit $laid {
  lassign [unit_insertion $unit] mean least most count
  dict set insertion $unit $mean
  puts $data "insertion $unit [format %.2f $mean] [format %.2f $least] [format %.2f $most] $count"
}

# Model of a balanced top-level tree: each unit clock pin gets the source latency that brings the
# unit's mean insertion up to the deepest one. The block ports see the deepest insertion itself,
# because the ports' delays are taken against the clock at the sinks.
set deepest [tcl::mathfunc::max {*}[dict values $insertion]]
set_clock_latency -source $deepest [get_clocks clk]
foreach unit $laid {
  set latency [expr {$deepest - [dict get $insertion $unit]}]
  create_generated_clock -name clk_u_$unit -source [get_ports clk] -divide_by 1 [get_pins u_$unit/clk]
  set_clock_latency -source $latency [get_clocks clk_u_$unit]
  puts $data "latency $unit [format %.2f $latency]"
}
set_propagated_clock [all_clocks]

# Stop if the model does not give every unit the deepest mean insertion
foreach unit $laid {
  set mean [lindex [unit_insertion $unit] 0]
  if {abs($mean - $deepest) > 0.5} {
    error "top_timing.tcl: the balanced model gives u_$unit a mean insertion of $mean ps, not $deepest ps"
  }
}
report_mode balanced $glue_pins

puts $data "end"
close $data
puts "top_timing.tcl: wrote [file join $out_dir timing_$corner.txt]"
