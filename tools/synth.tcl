# IFU synthesis script

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return [string trim $::env($name)]
}

# Expand a file list: one source a line, comments, and nested -f lists
proc list_sources {list_file} {
  set sources {}
  set channel [open $list_file r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[list_sources $nested]
    } elseif {[string match "-*" $line]} {
      close $channel
      error "synth.tcl: $list_file: option '$line' is not supported"
    } else {
      lappend sources $line
    }
  }
  close $channel
  return $sources
}

# Settings from the environment, which flow.mk fills in
set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
set reports $out/reports
file mkdir $reports

# Threads
set_thread_count [setting SYNTH_THREADS]

# Standard cells first, because the first library sets the time unit (ps); macros last
read_liberty [setting SYNTH_CELL_LIBS]
read_liberty [setting SYNTH_MACRO_LIBS]
set_dont_use [setting SYNTH_DONT_USE]
read_lef [setting SYNTH_LEFS]

# Registers keep their polarity, so an equivalence check can pair them with the RTL
set_design_rules -same_polarity
set_reset_inputs [setting SYNTH_RESET]

# Read and elaborate the design
set sources [list_sources [setting SYNTH_FILE_LIST]]
puts "synth.tcl: reading [llength $sources] sources of $top"
read_rtl -top $top {*}$sources
link_design

# Note which units the tree instantiates
set units {}
foreach unit [setting SYNTH_UNITS] {
  if {[llength [get_cells -quiet $unit]] > 0} {
    lappend units $unit
  } else {
    puts "synth.tcl: $unit is not instantiated in $top"
  }
}

# Constraints and synthesis
read_sdc [setting SYNTH_SDC]
synthesize -effort [setting SYNTH_EFFORT]
write_netlist $out/$top.v

# Totals
report_results > $reports/results.rpt
report_cell_usage > $reports/cell_usage.rpt
report_design_area > $reports/area.rpt
report_checks > $reports/worst_path.rpt
report_checks -slack_max 0 -path_count 100000 -format end > $reports/failing_endpoints.rpt
report_estimate -path_count 4 > $reports/estimate.rpt

# Input pins of the cells whose names begin with a prefix; clock and reset pins are no endpoints
proc endpoints_under {prefix} {
  set cells [get_cells -quiet ${prefix}*]
  if {[llength $cells] == 0} {
    return {}
  }
  return [get_pins -quiet -of_objects $cells -filter "direction == input"]
}

# Worst path into each unit, as the flattened names of its registers and macros show
foreach unit [setting SYNTH_UNITS] {
  set report $reports/unit_$unit.rpt
  if {$unit ni $units} {
    set channel [open $report w]
    puts $channel "not instantiated: $unit"
    close $channel
    continue
  }
  set pins [endpoints_under $unit.]
  if {[llength $pins] == 0} {
    error "synth.tcl: no register or macro of $unit is left in the netlist"
  }
  report_checks -to $pins > $report
}

# Worst path into the registers of the top level itself, outside every unit
set top_registers {}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  set inside 0
  foreach unit $units {
    if {[string match $unit.* $name]} {
      set inside 1
      break
    }
  }
  if {!$inside} {
    lappend top_registers $cell
  }
}
if {[llength $top_registers] > 0} {
  report_checks -to [get_pins -of_objects $top_registers -filter "direction == input"] \
      > $reports/unit_top.rpt
} else {
  set channel [open $reports/unit_top.rpt w]
  puts $channel "not instantiated: top"
  close $channel
}

# Worst path to the output ports
report_checks -to [all_outputs] > $reports/unit_outputs.rpt

puts "synth.tcl: netlist $out/$top.v, reports in $reports"
