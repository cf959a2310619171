# Safety controller proof
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_ecc_pkg.sv kh_uop_cache_pkg.sv kh_sync.sv kh_regs.sv kh_bist_march.sv kh_bist.sv kh_safety_scrub.sv kh_safety.sv kh_safety_formal.sv --top kh_safety_formal
prep -top kh_safety_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/pkg/kh_ecc_pkg.sv
../../rtl/uop_cache/kh_uop_cache_pkg.sv
../../rtl/shared/kh_sync.sv
../../rtl/regs/kh_regs.sv
../../rtl/safety/kh_bist_march.sv
../../rtl/safety/kh_bist.sv
../../rtl/safety/kh_safety_scrub.sv
../../rtl/safety/kh_safety.sv
kh_safety_formal.sv
