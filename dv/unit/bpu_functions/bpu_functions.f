rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
dv/unit/bpu_functions/kh_bpu_functions_tb.sv
