# Khulna-IFU timing constraints

# ASAP7's library time unit is the picosecond
set clock_period 2500.0

# External share of the cycle at every port, as fractions of the period
set input_delay_max_fraction  0.40
set input_delay_min_fraction  0.10
set output_delay_max_fraction 0.40
set output_delay_min_fraction -0.02

create_clock -name clk -period $clock_period [get_ports clk]

# Inputs, the reset among them, because the SoC releases it synchronously
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$input_delay_max_fraction * $clock_period}] $data_inputs
set_input_delay -clock clk -min [expr {$input_delay_min_fraction * $clock_period}] $data_inputs

# Outputs: a negative minimum is the receiver's hold time
set_output_delay -clock clk -max [expr {$output_delay_max_fraction * $clock_period}] [all_outputs]
set_output_delay -clock clk -min [expr {$output_delay_min_fraction * $clock_period}] [all_outputs]

# The safe-state request is asynchronous and enters through its synchronizer
set_false_path -from [get_ports sm_ifu_safe_request_async]

# Before placement the reset net is unbuffered, so only data pins are timed. The layout takes this
# exception back (unset_path_exceptions) once the reset tree is built.
set_false_path -to [all_registers -async_pins]
