# Register block covers
[options]
mode cover
depth 6

[engines]
smtbmc yices

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_regs.sv kh_regs_formal.sv --top kh_regs_formal
prep -top kh_regs_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/regs/kh_regs.sv
kh_regs_formal.sv
