rtl/pkg/kh_ecc_pkg.sv
dv/unit/ecc/kh_ecc_tb.sv
