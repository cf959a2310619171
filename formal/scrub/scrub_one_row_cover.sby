# Scrub queue covers with TWO_SETS 0
[options]
mode cover
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_safety_scrub.sv kh_safety_scrub_formal.sv --top kh_safety_scrub_formal -G TWO_SETS=0
prep -top kh_safety_scrub_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/safety/kh_safety_scrub.sv
kh_safety_scrub_formal.sv
