rtl/pkg/kh_pkg.sv
dv/model/kh_ref_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
dv/unit/safety/kh_bist_standin.sv
dv/unit/safety/kh_regs_standin.sv
rtl/shared/kh_sync.sv
rtl/safety/kh_safety_scrub.sv
rtl/safety/kh_safety.sv
rtl/checkers/kh_safety_checker.sv
rtl/checkers/kh_safety_scrub_checker.sv
rtl/checkers/kh_safety_bind.sv
rtl/checkers/kh_scrub_queue_checker.sv
rtl/checkers/kh_scrub_queue_bind.sv
rtl/checkers/kh_safety_progress_checker.sv
rtl/checkers/kh_safety_progress_bind.sv
dv/unit/safety/kh_safety_tb.sv
