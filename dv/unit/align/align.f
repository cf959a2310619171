rtl/pkg/kh_pkg.sv
rtl/fetch/kh_align.sv
rtl/checkers/kh_align_checker.sv
rtl/checkers/kh_align_bind.sv
dv/unit/align/kh_align_tb.sv
