-f dv/ram/ram_models.f
rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/pkg/kh_ecc_pkg.sv
rtl/shared/kh_ram_1rw.sv
rtl/bpu/kh_btb.sv
rtl/checkers/kh_btb_checker.sv
rtl/checkers/kh_btb_bind.sv
dv/unit/btb/kh_btb_tb.sv
