# Delivery proof at a queue depth of 8
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_queue_pointers.sv kh_deliver_paths.sv kh_deliver_merge.sv kh_deliver.sv kh_deliver_formal.sv --top kh_deliver_formal -G DELIVERY_QUEUE_DEPTH=8
prep -top kh_deliver_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/deliver/kh_queue_pointers.sv
../../rtl/deliver/kh_deliver_paths.sv
../../rtl/deliver/kh_deliver_merge.sv
../../rtl/deliver/kh_deliver.sv
kh_deliver_formal.sv
