`verilator_config

// Package constants serve every unit, the checkers and the testbench, so a build that leaves some
// of them unused is normal.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/uop_cache/kh_uop_cache_pkg.sv"

// The macro models take the PDK's macro names, several to a file.
lint_off -rule DECLFILENAME -file "*dv/ram/kh_fakeram_shells.sv"

// Backdoor hooks take 32-bit row and bit numbers, and small arrays use only the low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/shared/kh_ram_1rw.sv" -match "*function variable*"
lint_off -rule UNUSEDSIGNAL -file "*dv/ram/kh_ram_storage_if.sv" -match "*function variable*"

// A bound checker takes whole ports of its unit and checks only the fields that its properties name.
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/*.sv"

// Checkers sample the asynchronous reset at the clock to check the outputs held during reset.
lint_off -rule SYNCASYNCNET -file "*rtl/kh_ifu.sv" -match "*'rst_n'*"
// The warning names the unit's own file when the unit is linted alone.
lint_off -rule SYNCASYNCNET -file "*rtl/regs/kh_regs.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/safety/kh_bist.sv" -match "*'rst_n'*"
lint_off -rule SYNCASYNCNET -file "*rtl/safety/kh_safety.sv" -match "*'rst_n'*"
