# Unit-level timing constraints

# ASAP7's library time unit is the picosecond
set clock_period 2500.0

# Flat shares for a module inside a layout unit (kh_tage, kh_itc) synthesized alone by make synth.
# They are a quick check of that module's own paths, not budgets that add up with its neighbours;
# the layout units take theirs from syn/pnr/budgets/.
set input_delay_max_fraction  0.20
set input_delay_min_fraction  0.10
set output_delay_max_fraction 0.40
set output_delay_min_fraction -0.02

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$input_delay_max_fraction * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {$input_delay_min_fraction * $clock_period}] $data_inputs

set_output_delay -clock clk -max [expr {$output_delay_max_fraction * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$output_delay_min_fraction * $clock_period}] [all_outputs]

# Only data pins are timed before the reset tree is built
set_false_path -to [all_registers -async_pins]
