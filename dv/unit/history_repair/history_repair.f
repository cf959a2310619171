rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/ftq/kh_ftq_queue.sv
rtl/ftq/kh_ftq_train_btb.sv
rtl/ftq/kh_ftq_train.sv
rtl/ftq/kh_ftq_repair.sv
rtl/ftq/kh_ftq.sv
rtl/checkers/kh_ftq_checker.sv
rtl/checkers/kh_ftq_bind.sv
rtl/checkers/kh_ftq_owner_checker.sv
rtl/checkers/kh_ftq_owner_bind.sv
dv/unit/history_repair/kh_history_repair_tb.sv
