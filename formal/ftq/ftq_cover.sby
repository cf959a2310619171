# Fetch target queue covers
[options]
mode cover
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang kh_pkg.sv kh_bpu_pkg.sv kh_safety_pkg.sv kh_ftq_queue.sv kh_ftq_train_btb.sv kh_ftq_train.sv kh_ftq_repair.sv kh_ftq.sv kh_ftq_formal.sv --top kh_ftq_formal
prep -top kh_ftq_formal

[files]
../../rtl/pkg/kh_pkg.sv
../../rtl/pkg/kh_bpu_pkg.sv
../../rtl/pkg/kh_safety_pkg.sv
../../rtl/ftq/kh_ftq_queue.sv
../../rtl/ftq/kh_ftq_train_btb.sv
../../rtl/ftq/kh_ftq_train.sv
../../rtl/ftq/kh_ftq_repair.sv
../../rtl/ftq/kh_ftq.sv
kh_ftq_formal.sv
