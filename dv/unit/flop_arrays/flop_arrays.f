rtl/pkg/kh_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/bpu/kh_flop_maint.sv
rtl/bpu/kh_ubtb.sv
rtl/bpu/kh_ras.sv
rtl/checkers/kh_flop_maint_checker.sv
rtl/checkers/kh_ubtb_checker.sv
rtl/checkers/kh_ras_checker.sv
rtl/checkers/kh_flop_maint_bind.sv
rtl/checkers/kh_ubtb_bind.sv
rtl/checkers/kh_ras_bind.sv
dv/unit/flop_arrays/kh_flop_arrays_tb.sv
