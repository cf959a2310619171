# Top-level glue synthesis

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "top_synth.tcl: $name is not set"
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
      error "top_synth.tcl: $list_file: option '$line' is not supported"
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
set_thread_count [setting SYNTH_THREADS]

# Standard cells first, because the first library sets the time unit (ps); macros last
read_liberty [setting SYNTH_CELL_LIBS]
read_liberty [setting SYNTH_MACRO_LIBS]
set_dont_use [setting SYNTH_DONT_USE]
read_lef [setting SYNTH_LEFS]

set_design_rules -same_polarity -keep_macros
set_reset_inputs [setting SYNTH_RESET]

# Read the design with every layout unit as a black box
set sources [list_sources [setting SYNTH_FILE_LIST]]
set boxes {}
foreach module [setting SYNTH_BOXES] {
  lappend boxes -blackbox $module
}
puts "top_synth.tcl: reading [llength $sources] sources of $top, boxes: [setting SYNTH_BOXES]"
read_rtl -top $top {*}$boxes {*}$sources
link_design

# Constraints and synthesis
read_sdc [setting SYNTH_SDC]
synthesize -effort [setting SYNTH_EFFORT]
write_netlist -noattr $out/$top.v

# Reports
report_results > $reports/results.rpt
report_cell_usage > $reports/cell_usage.rpt
report_checks > $reports/worst_path.rpt

puts "top_synth.tcl: netlist $out/$top.v, reports in $reports"
