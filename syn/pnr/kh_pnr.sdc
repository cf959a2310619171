# Layout unit constraints

# ASAP7's library time unit is the picosecond
set clock_period 2500.0

create_clock -name clk -period $clock_period [get_ports clk]

# Margin for what no unit run times: the skew between the clock pins of two units and the top-level
# wire between their pins. Every port path loses it, while paths inside the unit keep the clock tree
# they are timed with, so the margin goes on the port delays rather than on the clock.
set setup_margin 50.0
set hold_margin  20.0

# Read the unit's port budgets, written from kh_ifu.sv by scripts/unit_budgets.py
set budget_file [file join $::env(DESIGN_DIR) budgets $::env(DESIGN_NAME).txt]
set budget_channel [open $budget_file r]
set budget_lines [split [read $budget_channel] "\n"]
close $budget_channel

# Apply each budget; a row that names no port is an error
set budgeted [dict create]
foreach line $budget_lines {
  if {[string trim $line] eq "" || [string index [string trim $line] 0] eq "#"} {
    continue
  }
  lassign $line port direction max_share min_share
  set ports [get_ports -quiet $port]
  if {[llength $ports] == 0} {
    error "kh_pnr.sdc: $budget_file names $port, which $::env(DESIGN_NAME) does not have"
  }
  set max_delay [expr {$max_share * $clock_period + $setup_margin}]
  set min_delay [expr {$min_share * $clock_period - $hold_margin}]
  if {$direction eq "input"} {
    set_input_delay -clock clk -max $max_delay $ports
    set_input_delay -clock clk -min $min_delay $ports
  } elseif {$direction eq "output"} {
    set_output_delay -clock clk -max $max_delay $ports
    set_output_delay -clock clk -min $min_delay $ports
  } else {
    error "kh_pnr.sdc: $budget_file gives $port the direction '$direction'"
  }
  dict set budgeted $port $direction
}

# Stop on a port without a budget, so that no port is left untimed
set unbudgeted {}
set port_count 0
set budgeted_count 0
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name eq "clk"} {
    continue
  }
  incr port_count
  regsub {\[[0-9]+\]$} $name {} base
  if {[dict exists $budgeted $base]} {
    incr budgeted_count
  } else {
    lappend unbudgeted $name
  }
}
if {[llength $unbudgeted] > 0} {
  error "kh_pnr.sdc: [llength $unbudgeted] ports of $::env(DESIGN_NAME) have no budget: [lrange $unbudgeted 0 19]"
}
puts "kh_pnr.sdc: budgets applied to $budgeted_count of $port_count port bits of $::env(DESIGN_NAME)"

# The reset net has no buffers until placement repairs it, so only data pins are timed before
# then. The layout takes this exception back after clock tree synthesis.
set_false_path -to [all_registers -async_pins]
