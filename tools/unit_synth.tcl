# Layout unit synthesis

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "unit_synth.tcl: $name is not set"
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
      error "unit_synth.tcl: $list_file: option '$line' is not supported"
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

# Registers keep their polarity, so the equivalence check can pair them with the RTL
set_design_rules -same_polarity
set_reset_inputs [setting SYNTH_RESET]

# Read and elaborate the unit
set sources [list_sources [setting SYNTH_FILE_LIST]]
puts "unit_synth.tcl: reading [llength $sources] sources for $top"
read_rtl -top $top {*}$sources
link_design

# Constraints. The layout SDC is sourced, not read with read_sdc, because read_sdc only warns
# (SDC-002) on a line that fails, and a port budget that is not applied must stop the run. The
# SDC finds its budget table as it does in the flow, by DESIGN_DIR and DESIGN_NAME.
set ::env(DESIGN_NAME) $top
set ::env(DESIGN_DIR) [file dirname [file normalize [setting SYNTH_SDC]]]
source [setting SYNTH_SDC]

# Synthesis and the stages that guide the equivalence check
synthesize -effort [setting SYNTH_EFFORT] -stages $out/stages
write_netlist -noattr $out/$top.v

# Reports
report_results > $reports/results.rpt
report_cell_usage > $reports/cell_usage.rpt
report_checks > $reports/worst_path.rpt
report_checks -path_delay min > $reports/worst_hold_path.rpt

puts "unit_synth.tcl: netlist $out/$top.v, reports in $reports"
