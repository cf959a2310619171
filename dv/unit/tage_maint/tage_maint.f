-f dv/ram/ram_models.f
rtl/pkg/kh_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/pkg/kh_ecc_pkg.sv
rtl/shared/kh_ram_1rw.sv
rtl/bpu/kh_maint_bank.sv
rtl/bpu/kh_maint_array.sv
rtl/bpu/kh_tage.sv
rtl/bpu/kh_itc.sv
rtl/checkers/kh_maint_bank_checker.sv
rtl/checkers/kh_tage_checker.sv
rtl/checkers/kh_itc_checker.sv
rtl/checkers/kh_maint_bank_bind.sv
rtl/checkers/kh_tage_bind.sv
rtl/checkers/kh_itc_bind.sv
dv/unit/tage_maint/kh_maint_test_ram.sv
dv/unit/tage_maint/kh_maint_array_check.sv
dv/unit/tage_maint/kh_tage_itc_check.sv
dv/unit/tage_maint/kh_tage_maint_tb.sv
