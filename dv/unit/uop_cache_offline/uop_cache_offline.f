-f dv/ram/ram_models.f
rtl/pkg/kh_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/pkg/kh_ecc_pkg.sv
rtl/shared/kh_ram_1rw.sv
rtl/shared/kh_prefix_adder.sv
rtl/uop_cache/kh_uop_cache_pkg.sv
rtl/uop_cache/kh_uop_cache_compare.sv
rtl/uop_cache/kh_uop_cache_result.sv
rtl/uop_cache/kh_uop_cache_lookup.sv
rtl/uop_cache/kh_uop_cache_fill.sv
rtl/uop_cache/kh_uop_cache.sv
rtl/checkers/kh_uop_cache_checker.sv
rtl/checkers/kh_uop_cache_bind.sv
dv/unit/uop_cache_offline/kh_uop_cache_offline_tb.sv
