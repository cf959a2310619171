rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
dv/model/kh_ref_selftest.sv
