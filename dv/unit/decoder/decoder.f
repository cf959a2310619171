rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
rtl/decode/kh_rvc_expand.sv
rtl/decode/kh_decoder.sv
dv/unit/decoder/kh_decoder_tb.sv
