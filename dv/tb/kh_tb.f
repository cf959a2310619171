dv/model/kh_ref_pkg.sv
dv/tb/kh_tb_pkg.sv
dv/tb/kh_reg_map_pkg.sv
dv/tb/kh_prog_pkg.sv
dv/tb/kh_l1i_bfm.sv
dv/tb/kh_itlb_bfm.sv
dv/tb/kh_backend_bfm.sv
dv/tb/kh_apb_bfm.sv
dv/tb/kh_sm_stub.sv
dv/tb/kh_port_monitor.sv
dv/tb/kh_safe_fetch_monitor.sv
dv/tb/kh_uop_cache_probe.sv
dv/tb/kh_cycle_probe.sv
dv/tb/kh_cache_tests.sv
dv/tb/kh_ram_registry.sv
dv/tb/kh_ram_backdoor.sv
dv/tb/kh_predict_tests.sv
dv/tb/kh_quality_tests.sv
dv/tb/kh_bimodal_tests.sv
dv/tb/kh_override_tests.sv
dv/tb/kh_ecc_tests.sv
dv/tb/kh_latency_tests.sv
dv/tb/kh_restart_tests.sv
dv/tb/kh_train_tests.sv
dv/tb/kh_safety_tests.sv
dv/tb/kh_reg_tests.sv
dv/tb/kh_review_tests.sv
dv/tb/kh_review_restart_tests.sv
dv/tb/kh_review_predict_tests.sv
dv/tb/kh_interface_tests.sv
dv/tb/kh_interface_more_tests.sv
dv/tb/kh_cover_tests.sv
dv/tb/kh_retire_tests.sv
dv/tb/kh_hot_loop_tests.sv
dv/tb/kh_rename_tests.sv
dv/tb/kh_cached_redirect_tests.sv
dv/tb/kh_loop_shape_tests.sv
dv/tb/kh_cache_review_tests.sv
dv/tb/kh_cache_limit_tests.sv
dv/tb/kh_no_follow_tests.sv
dv/tb/kh_btb_row_tests.sv
dv/tb/kh_redirect_tests.sv
dv/tb/tb.sv
