// Khulna-IFU top level

module kh_ifu
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Boot strap
    input logic [PC_WIDTH-1:0] soc_ifu_boot_pc,

    // iTLB
    output logic                      ifu_itlb_req_valid,
    input  logic                      itlb_ifu_req_ready,
    output logic [      PC_WIDTH-1:0] ifu_itlb_req_vaddr,
    output logic [FETCH_ID_WIDTH-1:0] ifu_itlb_req_id,
    input  logic                      itlb_ifu_resp_valid,
    input  logic [FETCH_ID_WIDTH-1:0] itlb_ifu_resp_id,
    input  logic [     PPN_WIDTH-1:0] itlb_ifu_resp_ppn,
    input  logic                      itlb_ifu_resp_page_fault,
    input  logic                      itlb_ifu_resp_access_fault,

    // L1I
    output logic                             ifu_l1i_req_valid,
    input  logic                             l1i_ifu_req_ready,
    output logic        [      PA_WIDTH-1:0] ifu_l1i_req_paddr,
    output logic        [FETCH_ID_WIDTH-1:0] ifu_l1i_req_id,
    input  logic                             l1i_ifu_resp_valid,
    input  logic        [FETCH_ID_WIDTH-1:0] l1i_ifu_resp_id,
    input  logic        [   WINDOW_BITS-1:0] l1i_ifu_resp_data,
    input  l1i_status_e [   CHUNK_COUNT-1:0] l1i_ifu_resp_status,
    input  logic                             l1i_ifu_resp_access_fault,
    input  logic                             l1i_ifu_evict_valid,
    output logic                             ifu_l1i_evict_ready,
    input  logic        [      PA_WIDTH-1:0] l1i_ifu_evict_paddr,

    // Rename
    output logic [RENAME_WIDTH-1:0] ifu_rename_valid,
    output uop_t [RENAME_WIDTH-1:0] ifu_rename_uop,
    input  logic                    rename_ifu_ready,

    // Back end
    input logic                                    be_ifu_redirect_valid,
    input backend_redirect_t                       be_ifu_redirect,
    input logic                                    be_ifu_commit_valid,
    input logic              [FTQ_INDEX_WIDTH-1:0] be_ifu_commit_ftq_index,

    // APB
    input  logic                        apb_ifu_psel,
    input  logic                        apb_ifu_penable,
    input  logic                        apb_ifu_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_ifu_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input  logic [                 2:0] apb_ifu_pprot,
    output logic [  APB_DATA_WIDTH-1:0] ifu_apb_prdata,
    output logic                        ifu_apb_pready,
    output logic                        ifu_apb_pslverr,

    // Safety manager
    input  logic         sm_ifu_safe_request_async,
    output logic         ifu_sm_fault_valid,
    input  logic         sm_ifu_fault_ready,
    output fault_event_t ifu_sm_fault,
    output logic         ifu_sm_fault_pending,
    output logic         ifu_sm_safe_state
);

  // Prediction to FTQ
  logic                                                bpu_ftq_write_valid_p3;
  ftq_block_t                                          bpu_ftq_block_p3;
  logic                                                ftq_bpu_ready;
  logic                                                ftq_bpu_restart_valid;
  bpu_restart_t                                        ftq_bpu_restart;

  // FTQ to router
  logic                                                ftq_fetch_queue_valid;
  ftq_block_t                                          ftq_fetch_queue_block;
  logic                     [     FTQ_INDEX_WIDTH-1:0] ftq_fetch_index;
  logic                                                fetch_ftq_ready;

  // Squash of the FTQ's own redirects, joined in each unit with the back end's
  squash_t                                             ftq_squash;

  // Router to delivery order queue
  logic                                                fetch_deliver_token_valid;
  segment_token_t                                      fetch_deliver_token;
  logic                                                deliver_fetch_token_ready;

  // Fetch buffer to aligner
  logic                                                fetch_align_valid;
  fetch_window_t                                       fetch_align_window;
  logic                                                align_fetch_ready;

  // Aligner to decoders
  logic                     [        DECODE_WIDTH-1:0] align_decode_valid;
  align_inst_t              [        DECODE_WIDTH-1:0] align_decode_inst;
  logic                                                decode_align_ready;

  // Decoders to delivery
  logic                     [        DECODE_WIDTH-1:0] decode_deliver_valid;
  decode_uop_t              [        DECODE_WIDTH-1:0] decode_deliver_uop;
  logic                                                deliver_decode_ready;

  // Decoder redirect
  logic                                                deliver_ftq_redirect_source_valid;
  decoder_redirect_source_t                            deliver_ftq_redirect_source;
  logic                                                deliver_ftq_redirect_valid;
  decoder_redirect_t                                   deliver_ftq_redirect;

  // Router and micro-op cache
  logic                                                fetch_ucache_lookup_valid;
  uop_cache_lookup_t                                   fetch_ucache_lookup;
  logic                                                ucache_fetch_lookup_ready;
  logic                                                ucache_fetch_result_valid;
  uop_cache_result_t                                   ucache_fetch_result;
  logic                                                fetch_ucache_result_ready;
  logic                                                fetch_ucache_result_accept;
  logic                                                ftq_ucache_early_valid;
  logic                                                ftq_fetch_bypass_open;
  logic                                                ucache_fetch_early_ready;
  logic                                                fetch_ucache_early_take;
  logic                                                fetch_ucache_early_drop;
  uop_cache_lookup_t                                   fetch_ucache_early_block;

  // Micro-op cache path to delivery
  logic                     [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid;
  decode_uop_t              [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop;
  logic                                                deliver_ucache_ready;

  // Fill from the decode path and flush from the back end

  // Delivered uops by path
  logic                     [  PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count;
  logic                     [  PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count;

  // Safety controller
  array_maint_t             [              ARRAYS-1:0] safety_array_maint;
  array_report_t            [              ARRAYS-1:0] array_safety_report;
  retire_mask_t                                        safety_retired_ways;
  logic                                                safety_bpu_enable;
  logic                                                safety_bpu_hold_p0;
  logic                                                safety_ucache_enable;
  logic                                                safety_ucache_flush_valid;
  logic                                                safety_safe_state;
  logic                                                safety_ftq_restart_valid;
  logic                                                bpu_ftq_trainable_p3;
  logic                                                fetch_ftq_idle;
  resume_point_t                                       deliver_ftq_resume;

  // Prediction checkpoint, metadata and training
  bpu_repair_t                                         ftq_bpu_repair;
  bpu_meta_t                                           bpu_ftq_meta_p3;
  logic                                                ftq_bpu_btb_update_valid;
  btb_update_t                                         ftq_bpu_btb_update;
  logic                                                bpu_ftq_btb_update_ready;
  logic                                                ftq_bpu_bimodal_update_valid;
  bimodal_update_t                                     ftq_bpu_bimodal_update;
  logic                                                bpu_ftq_bimodal_update_ready;
  logic                     [         TAGE_TABLES-1:0] ftq_bpu_tage_update_valid;
  tage_update_t             [         TAGE_TABLES-1:0] ftq_bpu_tage_update;
  logic                     [         TAGE_TABLES-1:0] bpu_ftq_tage_update_ready;
  logic                                                ftq_bpu_itc_update_valid;
  itc_update_t                                         ftq_bpu_itc_update;
  logic                                                bpu_ftq_itc_update_ready;

  // Prediction pipeline
  kh_bpu u_bpu (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .safety_bpu_maint            (safety_array_maint[BPU_ARRAYS-1:0]),
      .bpu_safety_report           (array_safety_report[BPU_ARRAYS-1:0]),
      .safety_bpu_retired_ways     (safety_retired_ways),
      .safety_bpu_enable           (safety_bpu_enable),
      .safety_bpu_hold_p0          (safety_bpu_hold_p0),
      .bpu_ftq_trainable_p3        (bpu_ftq_trainable_p3),
      .soc_bpu_boot_pc             (soc_ifu_boot_pc),
      .ftq_bpu_restart_valid       (ftq_bpu_restart_valid),
      .ftq_bpu_restart             (ftq_bpu_restart),
      .bpu_ftq_write_valid_p3      (bpu_ftq_write_valid_p3),
      .bpu_ftq_block_p3            (bpu_ftq_block_p3),
      .ftq_bpu_ready               (ftq_bpu_ready),
      .ftq_bpu_repair              (ftq_bpu_repair),
      .bpu_ftq_meta_p3             (bpu_ftq_meta_p3),
      .ftq_bpu_btb_update_valid    (ftq_bpu_btb_update_valid),
      .ftq_bpu_btb_update          (ftq_bpu_btb_update),
      .bpu_ftq_btb_update_ready    (bpu_ftq_btb_update_ready),
      .ftq_bpu_bimodal_update_valid(ftq_bpu_bimodal_update_valid),
      .ftq_bpu_bimodal_update      (ftq_bpu_bimodal_update),
      .bpu_ftq_bimodal_update_ready(bpu_ftq_bimodal_update_ready),
      .ftq_bpu_tage_update_valid   (ftq_bpu_tage_update_valid),
      .ftq_bpu_tage_update         (ftq_bpu_tage_update),
      .bpu_ftq_tage_update_ready   (bpu_ftq_tage_update_ready),
      .ftq_bpu_itc_update_valid    (ftq_bpu_itc_update_valid),
      .ftq_bpu_itc_update          (ftq_bpu_itc_update),
      .bpu_ftq_itc_update_ready    (bpu_ftq_itc_update_ready)
  );

  // Fetch target queue
  kh_ftq u_ftq (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .safety_ftq_restart_valid         (safety_ftq_restart_valid),
      .safety_ftq_safe_state            (safety_safe_state),
      .fetch_ftq_idle                   (fetch_ftq_idle),
      .deliver_ftq_resume               (deliver_ftq_resume),
      .bpu_ftq_trainable_p3             (bpu_ftq_trainable_p3),
      .safety_ftq_retired_ways          (safety_retired_ways),
      .be_ftq_redirect_valid            (be_ifu_redirect_valid),
      .be_ftq_redirect                  (be_ifu_redirect),
      .be_ftq_commit_valid              (be_ifu_commit_valid),
      .be_ftq_commit_index              (be_ifu_commit_ftq_index),
      .deliver_ftq_redirect_valid       (deliver_ftq_redirect_valid),
      .deliver_ftq_redirect             (deliver_ftq_redirect),
      .deliver_ftq_redirect_source_valid(deliver_ftq_redirect_source_valid),
      .deliver_ftq_redirect_source      (deliver_ftq_redirect_source),
      .bpu_ftq_write_valid_p3           (bpu_ftq_write_valid_p3),
      .bpu_ftq_block_p3                 (bpu_ftq_block_p3),
      .ftq_bpu_ready                    (ftq_bpu_ready),
      .ftq_bpu_restart_valid            (ftq_bpu_restart_valid),
      .ftq_bpu_restart                  (ftq_bpu_restart),
      .ftq_fetch_queue_valid            (ftq_fetch_queue_valid),
      .ftq_fetch_queue_block            (ftq_fetch_queue_block),
      .ftq_fetch_index                  (ftq_fetch_index),
      .fetch_ftq_ready                  (fetch_ftq_ready),
      .ftq_fetch_bypass_open            (ftq_fetch_bypass_open),
      .ftq_ucache_early_valid           (ftq_ucache_early_valid),
      .ftq_squash                       (ftq_squash),
      .ftq_bpu_repair                   (ftq_bpu_repair),
      .bpu_ftq_meta_p3                  (bpu_ftq_meta_p3),
      .ftq_bpu_btb_update_valid         (ftq_bpu_btb_update_valid),
      .ftq_bpu_btb_update               (ftq_bpu_btb_update),
      .bpu_ftq_btb_update_ready         (bpu_ftq_btb_update_ready),
      .ftq_bpu_bimodal_update_valid     (ftq_bpu_bimodal_update_valid),
      .ftq_bpu_bimodal_update           (ftq_bpu_bimodal_update),
      .bpu_ftq_bimodal_update_ready     (bpu_ftq_bimodal_update_ready),
      .ftq_bpu_tage_update_valid        (ftq_bpu_tage_update_valid),
      .ftq_bpu_tage_update              (ftq_bpu_tage_update),
      .bpu_ftq_tage_update_ready        (bpu_ftq_tage_update_ready),
      .ftq_bpu_itc_update_valid         (ftq_bpu_itc_update_valid),
      .ftq_bpu_itc_update               (ftq_bpu_itc_update),
      .bpu_ftq_itc_update_ready         (bpu_ftq_itc_update_ready)
  );

  // Router, iTLB and L1I requests, fetch buffer
  kh_fetch u_fetch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .safety_fetch_safe_state   (safety_safe_state),
      .fetch_ftq_idle            (fetch_ftq_idle),
      .be_fetch_redirect_valid   (be_ifu_redirect_valid),
      .be_fetch_redirect_target  (be_ifu_redirect.target),
      .ftq_squash                (ftq_squash),
      .ftq_fetch_queue_valid     (ftq_fetch_queue_valid),
      .ftq_fetch_queue_block     (ftq_fetch_queue_block),
      .ftq_fetch_index           (ftq_fetch_index),
      .fetch_ftq_ready           (fetch_ftq_ready),
      .ftq_fetch_bypass_open     (ftq_fetch_bypass_open),
      .bpu_fetch_write_valid_p3  (bpu_ftq_write_valid_p3),
      .bpu_fetch_block_p3        (bpu_ftq_block_p3),
      .fetch_deliver_token_valid (fetch_deliver_token_valid),
      .fetch_deliver_token       (fetch_deliver_token),
      .deliver_fetch_token_ready (deliver_fetch_token_ready),
      .ifu_itlb_req_valid        (ifu_itlb_req_valid),
      .itlb_ifu_req_ready        (itlb_ifu_req_ready),
      .ifu_itlb_req_vaddr        (ifu_itlb_req_vaddr),
      .ifu_itlb_req_id           (ifu_itlb_req_id),
      .itlb_ifu_resp_valid       (itlb_ifu_resp_valid),
      .itlb_ifu_resp_id          (itlb_ifu_resp_id),
      .itlb_ifu_resp_ppn         (itlb_ifu_resp_ppn),
      .itlb_ifu_resp_page_fault  (itlb_ifu_resp_page_fault),
      .itlb_ifu_resp_access_fault(itlb_ifu_resp_access_fault),
      .ifu_l1i_req_valid         (ifu_l1i_req_valid),
      .l1i_ifu_req_ready         (l1i_ifu_req_ready),
      .ifu_l1i_req_paddr         (ifu_l1i_req_paddr),
      .ifu_l1i_req_id            (ifu_l1i_req_id),
      .l1i_ifu_resp_valid        (l1i_ifu_resp_valid),
      .l1i_ifu_resp_id           (l1i_ifu_resp_id),
      .l1i_ifu_resp_data         (l1i_ifu_resp_data),
      .l1i_ifu_resp_status       (l1i_ifu_resp_status),
      .l1i_ifu_resp_access_fault (l1i_ifu_resp_access_fault),
      .fetch_align_valid         (fetch_align_valid),
      .fetch_align_window        (fetch_align_window),
      .align_fetch_ready         (align_fetch_ready),
      .fetch_ucache_lookup_valid (fetch_ucache_lookup_valid),
      .fetch_ucache_lookup       (fetch_ucache_lookup),
      .ucache_fetch_lookup_ready (ucache_fetch_lookup_ready),
      .ucache_fetch_result_valid (ucache_fetch_result_valid),
      .ucache_fetch_result       (ucache_fetch_result),
      .fetch_ucache_result_ready (fetch_ucache_result_ready),
      .fetch_ucache_result_accept(fetch_ucache_result_accept),
      .ucache_fetch_early_ready  (ucache_fetch_early_ready),
      .fetch_ucache_early_take   (fetch_ucache_early_take),
      .fetch_ucache_early_drop   (fetch_ucache_early_drop),
      .fetch_ucache_early_block  (fetch_ucache_early_block)
  );

  // Micro-op cache
  kh_uop_cache u_uop_cache (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .safety_ucache_maint       (safety_array_maint[ARRAYS-1:UOP_CACHE_ARRAY_BASE]),
      .ucache_safety_report      (array_safety_report[ARRAYS-1:UOP_CACHE_ARRAY_BASE]),
      .be_ucache_redirect_valid  (be_ifu_redirect_valid),
      .be_ucache_redirect_target (be_ifu_redirect.target),
      .be_ucache_target_fault    (be_ifu_redirect.target_fault),
      .ftq_squash                (ftq_squash),
      .be_ucache_cache_flush     (be_ifu_redirect.cache_flush),
      .safety_ucache_flush_valid (safety_ucache_flush_valid),
      .regs_ucache_enable        (safety_ucache_enable),
      .safety_ucache_safe_state  (safety_safe_state),
      .fetch_ucache_lookup_valid (fetch_ucache_lookup_valid),
      .fetch_ucache_lookup       (fetch_ucache_lookup),
      .ucache_fetch_lookup_ready (ucache_fetch_lookup_ready),
      .ucache_fetch_result_valid (ucache_fetch_result_valid),
      .ucache_fetch_result       (ucache_fetch_result),
      .fetch_ucache_result_ready (fetch_ucache_result_ready),
      .fetch_ucache_result_accept(fetch_ucache_result_accept),
      .ftq_ucache_early_valid    (ftq_ucache_early_valid),
      .ucache_fetch_early_ready  (ucache_fetch_early_ready),
      .fetch_ucache_early_take   (fetch_ucache_early_take),
      .fetch_ucache_early_drop   (fetch_ucache_early_drop),
      .fetch_ucache_early_block  (fetch_ucache_early_block),
      .ucache_deliver_valid      (ucache_deliver_valid),
      .ucache_deliver_uop        (ucache_deliver_uop),
      .deliver_ucache_ready      (deliver_ucache_ready),
      .decode_ucache_valid       (decode_deliver_valid),
      .decode_ucache_fill_uop    (decode_deliver_uop),
      .deliver_ucache_fill_ready (deliver_decode_ready),
      .l1i_ucache_evict_valid    (l1i_ifu_evict_valid),
      .ucache_l1i_evict_ready    (ifu_l1i_evict_ready),
      .l1i_ucache_evict_paddr    (l1i_ifu_evict_paddr)
  );

  // Instruction extraction
  kh_align u_align (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .be_align_redirect_valid (be_ifu_redirect_valid),
      .be_align_redirect_target(be_ifu_redirect.target),
      .ftq_squash              (ftq_squash),
      .fetch_align_valid       (fetch_align_valid),
      .fetch_align_window      (fetch_align_window),
      .align_fetch_ready       (align_fetch_ready),
      .align_decode_valid      (align_decode_valid),
      .align_decode_inst       (align_decode_inst),
      .decode_align_ready      (decode_align_ready)
  );

  // Four decoder lanes
  kh_decode u_decode (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .be_decode_redirect_valid (be_ifu_redirect_valid),
      .be_decode_redirect_target(be_ifu_redirect.target),
      .ftq_squash               (ftq_squash),
      .align_decode_valid       (align_decode_valid),
      .align_decode_inst        (align_decode_inst),
      .decode_align_ready       (decode_align_ready),
      .decode_deliver_valid     (decode_deliver_valid),
      .decode_deliver_uop       (decode_deliver_uop),
      .deliver_decode_ready     (deliver_decode_ready)
  );

  // Path merge, continuity check and delivery queue
  kh_deliver u_deliver (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .deliver_ftq_resume               (deliver_ftq_resume),
      .soc_deliver_boot_pc              (soc_ifu_boot_pc),
      .be_deliver_redirect_valid        (be_ifu_redirect_valid),
      .be_deliver_redirect_target       (be_ifu_redirect.target),
      .ftq_squash                       (ftq_squash),
      .fetch_deliver_token_valid        (fetch_deliver_token_valid),
      .fetch_deliver_token              (fetch_deliver_token),
      .deliver_fetch_token_ready        (deliver_fetch_token_ready),
      .decode_deliver_valid             (decode_deliver_valid),
      .decode_deliver_uop               (decode_deliver_uop),
      .deliver_decode_ready             (deliver_decode_ready),
      .ucache_deliver_valid             (ucache_deliver_valid),
      .ucache_deliver_uop               (ucache_deliver_uop),
      .deliver_ucache_ready             (deliver_ucache_ready),
      .deliver_regs_decode_count        (deliver_regs_decode_count),
      .deliver_regs_cache_count         (deliver_regs_cache_count),
      .deliver_ftq_redirect_valid       (deliver_ftq_redirect_valid),
      .deliver_ftq_redirect             (deliver_ftq_redirect),
      .deliver_ftq_redirect_source_valid(deliver_ftq_redirect_source_valid),
      .deliver_ftq_redirect_source      (deliver_ftq_redirect_source),
      .ifu_rename_valid                 (ifu_rename_valid),
      .ifu_rename_uop                   (ifu_rename_uop),
      .rename_ifu_ready                 (rename_ifu_ready)
  );

  // Safety controller and register block
  kh_safety u_safety (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_ifu_psel             (apb_ifu_psel),
      .apb_ifu_penable          (apb_ifu_penable),
      .apb_ifu_pwrite           (apb_ifu_pwrite),
      .apb_ifu_paddr            (apb_ifu_paddr),
      .apb_ifu_pwdata           (apb_ifu_pwdata),
      .apb_ifu_pstrb            (apb_ifu_pstrb),
      .apb_ifu_pprot            (apb_ifu_pprot),
      .ifu_apb_prdata           (ifu_apb_prdata),
      .ifu_apb_pready           (ifu_apb_pready),
      .ifu_apb_pslverr          (ifu_apb_pslverr),
      .sm_ifu_safe_request_async(sm_ifu_safe_request_async),
      .ifu_sm_fault_valid       (ifu_sm_fault_valid),
      .sm_ifu_fault_ready       (sm_ifu_fault_ready),
      .ifu_sm_fault             (ifu_sm_fault),
      .ifu_sm_fault_pending     (ifu_sm_fault_pending),
      .ifu_sm_safe_state        (ifu_sm_safe_state),
      .safety_array_maint       (safety_array_maint),
      .array_safety_report      (array_safety_report),
      .safety_retired_ways      (safety_retired_ways),
      .safety_bpu_enable        (safety_bpu_enable),
      .safety_bpu_hold_p0       (safety_bpu_hold_p0),
      .safety_ucache_enable     (safety_ucache_enable),
      .safety_ucache_flush_valid(safety_ucache_flush_valid),
      .safety_safe_state        (safety_safe_state),
      .safety_ftq_restart_valid (safety_ftq_restart_valid),
      .deliver_safety_resume    (deliver_ftq_resume),
      .deliver_regs_decode_count(deliver_regs_decode_count),
      .deliver_regs_cache_count (deliver_regs_cache_count)
  );

endmodule
