-f dv/ram/ram_models.f
rtl/shared/kh_ram_1rw.sv
dv/unit/ram/kh_ram_check.sv
dv/unit/ram/kh_ram_tb.sv
