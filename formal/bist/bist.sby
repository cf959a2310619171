# BIST march proof
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_bist_march.sv kh_bist_march_formal.sv --top kh_bist_march_formal
prep -top kh_bist_march_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/safety/kh_bist_march.sv
kh_bist_march_formal.sv
