rtl/pkg/kh_pkg.sv
rtl/pkg/kh_bpu_pkg.sv
rtl/pkg/kh_safety_pkg.sv
rtl/pkg/kh_ecc_pkg.sv
rtl/shared/kh_ram_1rw.sv
rtl/shared/kh_sync.sv
rtl/shared/kh_prefix_adder.sv
rtl/bpu/kh_flop_maint.sv
rtl/bpu/kh_ubtb.sv
rtl/bpu/kh_btb.sv
rtl/bpu/kh_maint_bank.sv
rtl/bpu/kh_maint_array.sv
rtl/bpu/kh_tage.sv
rtl/bpu/kh_itc.sv
rtl/bpu/kh_ras.sv
rtl/bpu/kh_bpu_select.sv
rtl/bpu/kh_bpu_resolve.sv
rtl/bpu/kh_bpu.sv
rtl/ftq/kh_ftq_queue.sv
rtl/ftq/kh_ftq_train_btb.sv
rtl/ftq/kh_ftq_train.sv
rtl/ftq/kh_ftq_repair.sv
rtl/ftq/kh_ftq.sv
rtl/fetch/kh_fetch_pkg.sv
rtl/fetch/kh_fetch_buffer.sv
rtl/fetch/kh_fetch_window.sv
rtl/fetch/kh_fetch.sv
rtl/fetch/kh_align.sv
rtl/decode/kh_rvc_expand.sv
rtl/decode/kh_decoder.sv
rtl/decode/kh_decode.sv
rtl/deliver/kh_queue_pointers.sv
rtl/deliver/kh_deliver_paths.sv
rtl/deliver/kh_deliver_merge.sv
rtl/deliver/kh_deliver.sv
rtl/uop_cache/kh_uop_cache_pkg.sv
rtl/uop_cache/kh_uop_cache_compare.sv
rtl/uop_cache/kh_uop_cache_result.sv
rtl/uop_cache/kh_uop_cache_lookup.sv
rtl/uop_cache/kh_uop_cache_fill.sv
rtl/uop_cache/kh_uop_cache.sv
rtl/regs/kh_regs.sv
rtl/safety/kh_bist_march.sv
rtl/safety/kh_bist.sv
rtl/safety/kh_safety_scrub.sv
rtl/safety/kh_safety.sv
rtl/kh_ifu.sv
