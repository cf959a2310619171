// Khulna-IFU top-level testbench

module tb;
  timeunit 1ns;
  timeprecision 1ps;
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;

  localparam logic [PC_WIDTH-1:0] CODE_BASE = 40'h00_8000_0000;
  localparam logic [PC_WIDTH-1:0] PAGED_BASE = 40'h00_4000_0000;
  localparam logic [PC_WIDTH-1:0] JUNK_BOOT_PC = 40'h00_1234_5670;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [PC_WIDTH-1:0] boot_pc = '0;

  // iTLB
  logic                          ifu_itlb_req_valid;
  logic                          itlb_ifu_req_ready;
  logic [PC_WIDTH-1:0]           ifu_itlb_req_vaddr;
  logic [FETCH_ID_WIDTH-1:0]     ifu_itlb_req_id;
  logic                          itlb_ifu_resp_valid;
  logic [FETCH_ID_WIDTH-1:0]     itlb_ifu_resp_id;
  logic [PPN_WIDTH-1:0]          itlb_ifu_resp_ppn;
  logic                          itlb_ifu_resp_page_fault;
  logic                          itlb_ifu_resp_access_fault;

  // L1I
  logic                          ifu_l1i_req_valid;
  logic                          l1i_ifu_req_ready;
  logic [PA_WIDTH-1:0]           ifu_l1i_req_paddr;
  logic [FETCH_ID_WIDTH-1:0]     ifu_l1i_req_id;
  logic                          l1i_ifu_resp_valid;
  logic [FETCH_ID_WIDTH-1:0]     l1i_ifu_resp_id;
  logic [WINDOW_BITS-1:0]        l1i_ifu_resp_data;
  l1i_status_e [CHUNK_COUNT-1:0] l1i_ifu_resp_status;
  logic                          l1i_ifu_resp_access_fault;
  logic                          l1i_ifu_evict_valid;
  logic                          ifu_l1i_evict_ready;
  logic [PA_WIDTH-1:0]           l1i_ifu_evict_paddr;

  // Rename and back end
  logic [RENAME_WIDTH-1:0]       ifu_rename_valid;
  uop_t [RENAME_WIDTH-1:0]       ifu_rename_uop;
  logic                          rename_ifu_ready;
  logic                          be_ifu_redirect_valid;
  backend_redirect_t             be_ifu_redirect;
  logic                          be_ifu_commit_valid;
  logic [FTQ_INDEX_WIDTH-1:0]    be_ifu_commit_ftq_index;

  // APB
  logic                          apb_ifu_psel;
  logic                          apb_ifu_penable;
  logic                          apb_ifu_pwrite;
  logic [APB_ADDR_WIDTH-1:0]     apb_ifu_paddr;
  logic [APB_DATA_WIDTH-1:0]     apb_ifu_pwdata;
  logic [APB_DATA_WIDTH/8-1:0]   apb_ifu_pstrb;
  logic [2:0]                    apb_ifu_pprot;
  logic [APB_DATA_WIDTH-1:0]     ifu_apb_prdata;
  logic                          ifu_apb_pready;
  logic                          ifu_apb_pslverr;

  // Safety manager
  logic                          sm_ifu_safe_request_async;
  logic                          ifu_sm_fault_valid;
  logic                          sm_ifu_fault_ready;
  fault_event_t                  ifu_sm_fault;
  logic                          ifu_sm_fault_pending;
  logic                          ifu_sm_safe_state;

  // 400 MHz
  always #1.25 clk = ~clk;

  kh_ifu dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .soc_ifu_boot_pc           (boot_pc),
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
      .l1i_ifu_evict_valid       (l1i_ifu_evict_valid),
      .ifu_l1i_evict_ready       (ifu_l1i_evict_ready),
      .l1i_ifu_evict_paddr       (l1i_ifu_evict_paddr),
      .ifu_rename_valid          (ifu_rename_valid),
      .ifu_rename_uop            (ifu_rename_uop),
      .rename_ifu_ready          (rename_ifu_ready),
      .be_ifu_redirect_valid     (be_ifu_redirect_valid),
      .be_ifu_redirect           (be_ifu_redirect),
      .be_ifu_commit_valid       (be_ifu_commit_valid),
      .be_ifu_commit_ftq_index   (be_ifu_commit_ftq_index),
      .apb_ifu_psel              (apb_ifu_psel),
      .apb_ifu_penable           (apb_ifu_penable),
      .apb_ifu_pwrite            (apb_ifu_pwrite),
      .apb_ifu_paddr             (apb_ifu_paddr),
      .apb_ifu_pwdata            (apb_ifu_pwdata),
      .apb_ifu_pstrb             (apb_ifu_pstrb),
      .apb_ifu_pprot             (apb_ifu_pprot),
      .ifu_apb_prdata            (ifu_apb_prdata),
      .ifu_apb_pready            (ifu_apb_pready),
      .ifu_apb_pslverr           (ifu_apb_pslverr),
      .sm_ifu_safe_request_async (sm_ifu_safe_request_async),
      .ifu_sm_fault_valid        (ifu_sm_fault_valid),
      .sm_ifu_fault_ready        (sm_ifu_fault_ready),
      .ifu_sm_fault              (ifu_sm_fault),
      .ifu_sm_fault_pending      (ifu_sm_fault_pending),
      .ifu_sm_safe_state         (ifu_sm_safe_state)
  );

  kh_itlb_bfm itlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (ifu_itlb_req_valid),
      .req_ready        (itlb_ifu_req_ready),
      .req_vaddr        (ifu_itlb_req_vaddr),
      .req_id           (ifu_itlb_req_id),
      .resp_valid       (itlb_ifu_resp_valid),
      .resp_id          (itlb_ifu_resp_id),
      .resp_ppn         (itlb_ifu_resp_ppn),
      .resp_page_fault  (itlb_ifu_resp_page_fault),
      .resp_access_fault(itlb_ifu_resp_access_fault)
  );

  kh_l1i_bfm l1i (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_valid        (ifu_l1i_req_valid),
      .req_ready        (l1i_ifu_req_ready),
      .req_paddr        (ifu_l1i_req_paddr),
      .req_id           (ifu_l1i_req_id),
      .resp_valid       (l1i_ifu_resp_valid),
      .resp_id          (l1i_ifu_resp_id),
      .resp_data        (l1i_ifu_resp_data),
      .resp_status      (l1i_ifu_resp_status),
      .resp_access_fault(l1i_ifu_resp_access_fault),
      .evict_valid      (l1i_ifu_evict_valid),
      .evict_ready      (ifu_l1i_evict_ready),
      .evict_paddr      (l1i_ifu_evict_paddr)
  );

  kh_backend_bfm backend (
      .clk             (clk),
      .rst_n           (rst_n),
      .rename_valid    (ifu_rename_valid),
      .rename_uop      (ifu_rename_uop),
      .rename_ready    (rename_ifu_ready),
      .redirect_valid  (be_ifu_redirect_valid),
      .redirect        (be_ifu_redirect),
      .commit_valid    (be_ifu_commit_valid),
      .commit_ftq_index(be_ifu_commit_ftq_index)
  );

  kh_apb_bfm apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_ifu_psel),
      .penable(apb_ifu_penable),
      .pwrite (apb_ifu_pwrite),
      .paddr  (apb_ifu_paddr),
      .pwdata (apb_ifu_pwdata),
      .pstrb  (apb_ifu_pstrb),
      .pprot  (apb_ifu_pprot),
      .prdata (ifu_apb_prdata),
      .pready (ifu_apb_pready),
      .pslverr(ifu_apb_pslverr)
  );

  kh_sm_stub safety (
      .clk               (clk),
      .rst_n             (rst_n),
      .safe_request_async(sm_ifu_safe_request_async),
      .fault_valid       (ifu_sm_fault_valid),
      .fault_ready       (sm_ifu_fault_ready),
      .fault             (ifu_sm_fault),
      .fault_pending     (ifu_sm_fault_pending),
      .safe_state        (ifu_sm_safe_state)
  );

  kh_port_monitor monitor (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .itlb_req_valid        (ifu_itlb_req_valid),
      .itlb_req_ready        (itlb_ifu_req_ready),
      .itlb_req_vaddr        (ifu_itlb_req_vaddr),
      .itlb_req_id           (ifu_itlb_req_id),
      .itlb_resp_valid       (itlb_ifu_resp_valid),
      .itlb_resp_id          (itlb_ifu_resp_id),
      .itlb_resp_ppn         (itlb_ifu_resp_ppn),
      .itlb_resp_page_fault  (itlb_ifu_resp_page_fault),
      .itlb_resp_access_fault(itlb_ifu_resp_access_fault),
      .l1i_req_valid         (ifu_l1i_req_valid),
      .l1i_req_ready         (l1i_ifu_req_ready),
      .l1i_req_paddr         (ifu_l1i_req_paddr),
      .l1i_req_id            (ifu_l1i_req_id),
      .l1i_resp_valid        (l1i_ifu_resp_valid),
      .evict_ready           (ifu_l1i_evict_ready),
      .rename_valid          (ifu_rename_valid),
      .rename_uop            (ifu_rename_uop),
      .rename_ready          (rename_ifu_ready),
      .redirect_valid        (be_ifu_redirect_valid),
      .redirect              (be_ifu_redirect),
      .apb_pready            (ifu_apb_pready),
      .sm_fault_valid        (ifu_sm_fault_valid),
      .sm_fault_ready        (sm_ifu_fault_ready),
      .sm_fault              (ifu_sm_fault)
  );

  kh_safe_fetch_monitor safe_fetch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .itlb_req_valid        (ifu_itlb_req_valid),
      .itlb_req_ready        (itlb_ifu_req_ready),
      .itlb_req_vaddr        (ifu_itlb_req_vaddr),
      .itlb_req_id           (ifu_itlb_req_id),
      .itlb_resp_valid       (itlb_ifu_resp_valid),
      .itlb_resp_page_fault  (itlb_ifu_resp_page_fault),
      .itlb_resp_access_fault(itlb_ifu_resp_access_fault),
      .l1i_req_valid         (ifu_l1i_req_valid),
      .l1i_req_ready         (l1i_ifu_req_ready),
      .l1i_req_id            (ifu_l1i_req_id),
      .l1i_resp_valid        (l1i_ifu_resp_valid),
      .l1i_resp_data         (l1i_ifu_resp_data),
      .l1i_resp_status       (l1i_ifu_resp_status),
      .redirect_valid        (be_ifu_redirect_valid),
      .safe_state            (ifu_sm_safe_state)
  );

  kh_uop_cache_probe probe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_cycle_probe cycle_probe (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_cache_tests cache_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .itlb_req_valid(ifu_itlb_req_valid),
      .itlb_req_ready(itlb_ifu_req_ready),
      .itlb_req_vaddr(ifu_itlb_req_vaddr),
      .l1i_req_valid (ifu_l1i_req_valid),
      .l1i_req_ready (l1i_ifu_req_ready),
      .l1i_req_paddr (ifu_l1i_req_paddr),
      .redirect_valid(be_ifu_redirect_valid)
  );

  kh_predict_tests predict_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .rename_valid  (ifu_rename_valid),
      .rename_uop    (ifu_rename_uop),
      .rename_ready  (rename_ifu_ready),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  kh_quality_tests quality_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  kh_bimodal_tests bimodal_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  kh_override_tests override_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  kh_safety_tests safety_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .itlb_req_valid(ifu_itlb_req_valid),
      .itlb_req_ready(itlb_ifu_req_ready),
      .itlb_req_vaddr(ifu_itlb_req_vaddr),
      .l1i_req_valid (ifu_l1i_req_valid),
      .l1i_req_ready (l1i_ifu_req_ready),
      .l1i_resp_valid(l1i_ifu_resp_valid),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect),
      .safe_state    (ifu_sm_safe_state)
  );

  kh_reg_tests reg_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_ecc_tests ecc_tests (
      .clk             (clk),
      .rst_n           (rst_n),
      .sm_fault_valid  (ifu_sm_fault_valid),
      .sm_fault_ready  (sm_ifu_fault_ready),
      .sm_fault        (ifu_sm_fault),
      .sm_fault_pending(ifu_sm_fault_pending),
      .sm_safe_state   (ifu_sm_safe_state)
  );

  kh_train_tests train_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_latency_tests latency_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_restart_tests restart_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_review_tests review_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_review_restart_tests review_restart_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_interface_tests interface_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_interface_more_tests interface_more_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_review_predict_tests review_predict_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  kh_cover_tests cover_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_retire_tests retire_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_loop_shape_tests loop_shape_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_cache_review_tests cache_review_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_cache_limit_tests cache_limit_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_no_follow_tests no_follow_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_btb_row_tests btb_row_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_redirect_tests redirect_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_rename_tests rename_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_cached_redirect_tests cached_redirect_tests (
      .clk  (clk),
      .rst_n(rst_n)
  );

  kh_hot_loop_tests hot_loop_tests (
      .clk           (clk),
      .rst_n         (rst_n),
      .redirect_valid(be_ifu_redirect_valid),
      .redirect      (be_ifu_redirect)
  );

  // No fetch for a redirect target with a target fault
  always @(posedge clk) begin
    if (rst_n && backend.target_fault_active && ifu_itlb_req_valid
        && ifu_itlb_req_vaddr == window_base(backend.fault_target))
      fail($sformatf("iTLB request for %h, the target of a target-fault redirect", ifu_itlb_req_vaddr));
    if (rst_n && backend.target_fault_active && ifu_l1i_req_valid
        && ifu_l1i_req_paddr == window_base(backend.fault_target))
      fail($sformatf("L1I request for %h, the target of a target-fault redirect", ifu_l1i_req_paddr));
  end

  string test_name;
  int trace_length = 4000;
  int progress_step = 2000;
  bit first_cycle_requests;
  int mid_resets;

  // Random mix of every feature, drawn from the seed
  function automatic void randomize_knobs();
    /*verilator no_inline_task*/
    l1i_max_latency = $urandom_range(12, 1);
    l1i_ready_percent = $urandom_range(100, 40);
    itlb_max_latency = $urandom_range(8, 1);
    itlb_ready_percent = $urandom_range(100, 40);
    rename_stall_percent = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(60, 5);
    rename_burst_percent = $urandom_range(30, 0);
    commit_latency = $urandom_range(12, 1);
    mispredict_max_delay = $urandom_range(20, 1);
    flush_permille = $urandom_range(10, 0);
    flush_pair_permille = $urandom_range(4, 0);
    target_fault_permille = $urandom_range(4, 0);
    evict_percent = $urandom_range(10, 0);
    apb_permille = $urandom_range(30, 0);
    safe_pin_permille = $urandom_range(10, 0);
  endfunction

  // Chunk and page faults of selected kinds
  function automatic void inject_faults(int chunk_permille, bit transient_ue, bit persistent_ue, bit poison,
                                        bit window_access, int page_percent, bit page_fault, bit page_access);
    /*verilator no_inline_task*/
    for (logic [PC_WIDTH-1:0] va = region_low; va < region_high; va += 8) begin
      int kind;
      if (!fetchable(va) || $urandom_range(999, 0) >= chunk_permille) continue;
      kind = $urandom_range(3, 0);
      for (int tries = 0; tries < 4; tries++) begin
        if ((kind == 0 && transient_ue) || (kind == 1 && persistent_ue) || (kind == 2 && poison)
            || (kind == 3 && window_access)) break;
        kind = (kind + 1) % 4;
      end
      case (kind)
        0: if (transient_ue) kh_ref_pkg::set_chunk_status(pa_of(va), L1I_UNCORRECTABLE, 1'b0);
        1: if (persistent_ue) kh_ref_pkg::set_chunk_status(pa_of(va), L1I_UNCORRECTABLE, 1'b1);
        2: if (poison) kh_ref_pkg::set_chunk_status(pa_of(va), L1I_POISON, 1'b1);
        default: if (window_access) kh_ref_pkg::set_window_access_fault(pa_of(va), 1'b1);
      endcase
    end
    if (!paging || !(page_fault || page_access)) return;
    for (logic [PC_WIDTH-1:0] va = region_low; va < region_high; va += 4096) begin
      logic [VPN_WIDTH-1:0] vpn = va[PC_WIDTH-1:PAGE_OFFSET_WIDTH];
      if (!page_of.exists(vpn) || $urandom_range(99, 0) >= page_percent) continue;
      if (page_fault && (!page_access || $urandom_range(1, 0))) map(vpn, page_of[vpn], 1'b1, 1'b0);
      else map(vpn, page_of[vpn], 1'b0, 1'b1);
    end
  endfunction

  function automatic mix_t make_mix(int compressed_percent, int cfi_percent, int illegal_percent,
                                    int taken_percent);
    /*verilator no_inline_task*/
    mix_t mix;
    mix.compressed_percent = compressed_percent;
    mix.cfi_percent = cfi_percent;
    mix.illegal_percent = illegal_percent;
    mix.taken_percent = taken_percent;
    return mix;
  endfunction

  // Random program, bare or paged
  function automatic void random_program(mix_t mix, bit paged, int bytes = 8192);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] base = paged ? PAGED_BASE : CODE_BASE;
    if (paged) begin
      enable_paging();
      map_range(base, (bytes + 4095) / 4096, 28'h00200);
    end
    build_random(base, bytes, mix);
    walk(base, trace_length, mix.taken_percent);
  endfunction

  // Random bytes
  function automatic void garbage_program(int bytes);
    /*verilator no_inline_task*/
    region_low = CODE_BASE;
    region_high = CODE_BASE + bytes;
    for (logic [PC_WIDTH-1:0] va = region_low; va < region_high; va += 2) begin
      slot_t slot;
      put16(va, 16'($urandom));
      slot.pc = va;
      slot.length = 2;
      slot.kind = SLOT_PLAIN;
      slot.bits = '0;
      code.push_back(slot);
    end
    walk(CODE_BASE, trace_length, 50);
  endfunction

  // Straddle sites and their faults
  logic [PC_WIDTH-1:0] straddle_transient_window;
  logic [PC_WIDTH-1:0] straddle_transient_page;
  function automatic void straddle_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] base = PAGED_BASE;
    build_straddles(base, 6);
    straddle_transient_window = base + 62;
    straddle_transient_page = base + 4 * 4096 - 2;
    kh_ref_pkg::set_chunk_status(pa_of(base + 64), L1I_UNCORRECTABLE, 1'b0);
    kh_ref_pkg::set_chunk_status(pa_of(base + 128), L1I_UNCORRECTABLE, 1'b1);
    kh_ref_pkg::set_chunk_status(pa_of(base + 192), L1I_POISON, 1'b1);
    kh_ref_pkg::set_window_access_fault(pa_of(base + 256), 1'b1);
    map(base[PC_WIDTH-1:PAGE_OFFSET_WIDTH] + 1, page_of[base[PC_WIDTH-1:PAGE_OFFSET_WIDTH] + 1], 1'b1, 1'b0);
    kh_ref_pkg::set_chunk_status(pa_of(base + 2 * 4096), L1I_UNCORRECTABLE, 1'b1);
    map(base[PC_WIDTH-1:PAGE_OFFSET_WIDTH] + 3, page_of[base[PC_WIDTH-1:PAGE_OFFSET_WIDTH] + 3], 1'b0, 1'b1);
    kh_ref_pkg::set_chunk_status(pa_of(base + 4 * 4096), L1I_UNCORRECTABLE, 1'b0);
    walk(base, code.size() + 400, 0);
  endfunction

  function automatic void straddle_checks();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] base = PAGED_BASE;
    logic [PA_WIDTH-1:0] window;
    require(trap_logged(base + 126, CAUSE_HARDWARE_ERROR, base + 128), "persistent UE on a window straddle's second half traps with its tval");
    require(trap_logged(base + 190, CAUSE_HARDWARE_ERROR, base + 192), "poison on a window straddle's second half traps with its tval");
    require(trap_logged(base + 254, CAUSE_FETCH_ACCESS, base + 256), "L1I access fault on a straddle's second window traps with its tval");
    require(trap_logged(base + 4094, CAUSE_FETCH_PAGE, base + 4096), "page fault on the second page of a straddle");
    require(trap_logged(base + 8190, CAUSE_HARDWARE_ERROR, base + 8192), "persistent UE on a page straddle's second half");
    require(trap_logged(base + 12286, CAUSE_FETCH_ACCESS, base + 12288), "iTLB access fault on the second page of a straddle");
    foreach (trap_log[i]) begin
      if (trap_log[i].pc == straddle_transient_window || trap_log[i].pc == straddle_transient_page)
        fail($sformatf("transient UE straddle at %h delivered a trap", trap_log[i].pc));
    end
    window = pa_of(base + 64);
    require(window_uncorrectable.exists(window) && window_reads[window] >= 2,
            "transient UE on a window straddle was returned and the window was read again");
    window = pa_of(base + 4 * 4096);
    require(window_uncorrectable.exists(window) && window_reads[window] >= 2,
            "transient UE on a page straddle was returned and the window was read again");
  endfunction

  // Kernel image and trace from the kernel flow
  function automatic void kernel_program();
    /*verilator no_inline_task*/
    string image, trace_file, boot_file;
    int handle;
    logic [PC_WIDTH-1:0] entry;
    string kernel_name;
    string kernel_dir = "build/kernels";
    void'($value$plusargs("kernel_dir=%s", kernel_dir));
    if ($value$plusargs("kernel=%s", kernel_name)) begin
      image = {kernel_dir, "/", kernel_name, ".hex"};
      trace_file = {kernel_dir, "/", kernel_name, ".trace"};
      boot_file = {kernel_dir, "/", kernel_name, ".boot"};
    end else if (!$value$plusargs("image=%s", image) || !$value$plusargs("trace=%s", trace_file)
                 || !$value$plusargs("boot=%s", boot_file)) begin
      fail("kernel test needs +kernel=NAME or +image, +trace and +boot");
      return;
    end
    $display("kernel image %s, trace %s", image, trace_file);
    if (!kh_ref_pkg::load_image(image)) fail($sformatf("cannot load image %s", image));
    if (!kh_ref_pkg::load_trace(trace_file)) fail($sformatf("cannot load trace %s", trace_file));
    trace.delete();
    for (int i = 0; i < kh_ref_pkg::trace_size(); i++) trace.push_back(kh_ref_pkg::trace_pc(i));
    if (trace.size() == 0) fail($sformatf("kernel trace %s is empty or missing", trace_file));
    handle = $fopen(boot_file, "r");
    if (handle == 0 || $fscanf(handle, "%h", entry) != 1) fail($sformatf("cannot read entry PC from %s", boot_file));
    else if (trace.size() > 0 && entry != trace[0])
      fail($sformatf("entry PC %h differs from the first trace PC %h", entry, trace[0]));
    if (handle != 0) $fclose(handle);
  endfunction

  // Test set-up: knobs first, then plusargs, then the program
  function automatic void set_up();
    /*verilator no_inline_task*/
    case (test_name)
      "kernel": ;
      "loops": trace_length = 20000;
      "isa": trace_length = 6000;
      "illegal": trace_length = 3000;
      "garbage": trace_length = 2000;
      "straddle": ;
      "poison", "access_fault": trace_length = 3000;
      "redirect_offsets": begin
        trace_length = 8000;
        flush_permille = 40;
        flush_pair_permille = 5;
      end
      "rename_backpressure": begin
        rename_stall_percent = 50;
        rename_burst_percent = 30;
      end
      "reset_mid": mid_resets = 3;
      "reset_first_cycle": begin
        first_cycle_requests = 1;
        mid_resets = 2;
        evict_percent = 5;
      end
      "target_fault": target_fault_permille = 40;
      "apb_safety": begin
        apb_permille = 200;
        safe_pin_permille = 50;
        evict_percent = 10;
      end
      "random", "random_start": begin
        randomize_knobs();
        trace_length = 8000;
      end
      default:
        if (!cache_tests.set_knobs(test_name) && !predict_tests.set_knobs(test_name)
            && !quality_tests.set_knobs(test_name) && !bimodal_tests.set_knobs(test_name)
            && !override_tests.set_knobs(test_name)
            && !ecc_tests.set_knobs(test_name)
            && !latency_tests.set_knobs(test_name) && !train_tests.set_knobs(test_name)
            && !safety_tests.set_knobs(test_name) && !reg_tests.set_knobs(test_name)
            && !restart_tests.set_knobs(test_name) && !review_tests.set_knobs(test_name)
            && !review_restart_tests.set_knobs(test_name) && !review_predict_tests.set_knobs(test_name)
            && !interface_tests.set_knobs(test_name) && !interface_more_tests.set_knobs(test_name)
            && !cover_tests.set_knobs(test_name) && !retire_tests.set_knobs(test_name)
            && !hot_loop_tests.set_knobs(test_name) && !loop_shape_tests.set_knobs(test_name)
            && !cache_review_tests.set_knobs(test_name) && !cache_limit_tests.set_knobs(test_name)
            && !no_follow_tests.set_knobs(test_name) && !btb_row_tests.set_knobs(test_name)
            && !redirect_tests.set_knobs(test_name) && !rename_tests.set_knobs(test_name)
            && !cached_redirect_tests.set_knobs(test_name))
          fail($sformatf("unknown test %s", test_name));
    endcase
    read_knob_plusargs();
    void'($value$plusargs("length=%d", trace_length));
    print_knobs();

    case (test_name)
      "kernel": kernel_program();
      "loops": random_program(make_mix(30, 10, 0, 85), 0);
      "isa": random_program(make_mix(40, 12, 0, 50), 0, 16384);
      "illegal": random_program(make_mix(30, 8, 25, 50), 0);
      "garbage": garbage_program(4096);
      "straddle": straddle_program();
      "poison": begin
        random_program(make_mix(30, 10, 0, 50), 1);
        inject_faults(40, 0, 0, 1, 0, 0, 0, 0);
      end
      "access_fault": begin
        random_program(make_mix(30, 10, 0, 50), 1, 16384);
        inject_faults(20, 0, 0, 0, 1, 50, 0, 1);
      end
      "redirect_offsets": begin
        build_offsets(CODE_BASE);
        walk(CODE_BASE, trace_length, 60);
      end
      "random", "random_start": begin
        bit paged = $urandom_range(1, 0);
        random_program(make_mix($urandom_range(60, 10), $urandom_range(20, 4), $urandom_range(3, 0),
                                $urandom_range(80, 20)), paged, 8192 * $urandom_range(4, 1));
        inject_faults($urandom_range(20, 0), 1, 1, 1, 1, 20, 1, 1);
      end
      "ucache_r1_straddle_loop", "ucache_r6_valid_flip", "ucache_r7_line_errors", "ucache_flush_during_fill", "ucache_evict_during_fill", "ucache_long_blocks", "ucache_path_switch",
      "ucache_random", "high_address":
        cache_tests.build(test_name);
      "btb_bogus_kernel", "btb_bogus_random", "btb_straddle_jump", "ras_leaf_calls", "loop7_offsets", "throughput",
      "btb_ecc_replay":
        predict_tests.build(test_name);
      "predict_quality": quality_tests.build(test_name);
      "predict_bimodal": bimodal_tests.build(test_name);
      "override_tagged": override_tests.build(test_name);
      "train_short_loop", "train_btb_cold_loop": train_tests.build(test_name);
      "redirect_latency": latency_tests.build(test_name);
      "restart_ftq_full", "restart_target_fault", "restart_cached_loop", "restart_rename_stall":
        restart_tests.build(test_name);
      default:
        if (ecc_tests.is_test(test_name)) ecc_tests.build(test_name);
        else if (review_predict_tests.is_test(test_name)) review_predict_tests.build(test_name);
        else if (!safety_tests.build(test_name) && !reg_tests.build(test_name) && !review_tests.build(test_name)
                 && !review_restart_tests.build(test_name) && !interface_tests.build(test_name)
                 && !interface_more_tests.build(test_name) && !cover_tests.build(test_name)
                 && !retire_tests.build(test_name) && !hot_loop_tests.build(test_name)
                 && !loop_shape_tests.build(test_name) && !cache_review_tests.build(test_name)
                 && !cache_limit_tests.build(test_name) && !no_follow_tests.build(test_name)
                 && !btb_row_tests.build(test_name) && !redirect_tests.build(test_name)
                 && !rename_tests.build(test_name) && !cached_redirect_tests.build(test_name))
          random_program(make_mix(30, 12, 1, 50), 0);
    endcase
    $display("program: %0d instructions laid out, trace of %0d committed instructions from %h",
             code.size(), trace.size(), trace.size() > 0 ? trace[0] : '0);
  endfunction

  // End-of-test requirements that keep a test from passing vacuously
  function automatic void final_checks();
    /*verilator no_inline_task*/
    require(committed_uops > 0, "some uops committed");
    safety.final_checks();
    case (test_name)
      "isa": begin
        for (int op = OP_ALU; op <= OP_FP_OP; op++) begin
          uop_op_e op_value = uop_op_e'(op);
          require(op_count[op] > 0, $sformatf("uop class %s delivered", op_value.name()));
        end
        for (int quadrant = 0; quadrant < 4; quadrant++)
          require(quadrant_count[quadrant] > 0, $sformatf("quadrant %0d delivered", quadrant));
        for (int kind = CFI_BRANCH; kind <= CFI_RETURN; kind++) begin
          cfi_kind_e kind_value = cfi_kind_e'(kind);
          require(cfi_count[kind] > 0, $sformatf("transfer kind %s delivered", kind_value.name()));
        end
      end
      "illegal": require(trap_count[CAUSE_ILLEGAL] >= 50, "at least 50 illegal-instruction traps");
      "garbage": require(trap_count[CAUSE_ILLEGAL] > 0, "illegal-instruction traps from garbage");
      "straddle": straddle_checks();
      "poison": require(trap_count[CAUSE_HARDWARE_ERROR] > 0, "hardware-error traps from poison");
      "access_fault": begin
        require(trap_count[CAUSE_FETCH_ACCESS] > 0, "access-fault traps");
        require(l1i_access_fault_seen > 0, "L1I access faults returned");
        require(itlb_access_fault_seen > 0, "iTLB access faults returned");
      end
      "redirect_offsets": begin
        for (int offset = 0; offset < 16; offset++) begin
          require(mispredict_offset_seen[offset] > 0, $sformatf("mispredict at halfword offset %0d", offset));
          require(flush_offset_seen[offset] > 0, $sformatf("flush target at halfword offset %0d", offset));
        end
      end
      "rename_backpressure": require(mispredict_count > 0, "mispredicts under backpressure");
      "reset_mid", "reset_first_cycle": require(reset_count == mid_resets + 1, "every planned reset applied");
      "target_fault": begin
        require(target_fault_seen[TARGET_FAULT_ACCESS] > 0, "access target fault delivered");
        require(target_fault_seen[TARGET_FAULT_PAGE] > 0, "page target fault delivered");
      end
      "apb_safety": begin
        require(apb_accesses > 0, "APB accesses completed");
        require(safety.toggles > 0, "safe-state pin toggled");
      end
      default: begin
        cache_tests.final_checks(test_name);
        predict_tests.final_checks(test_name);
        quality_tests.final_checks(test_name);
        bimodal_tests.final_checks(test_name);
        override_tests.final_checks(test_name);
        ecc_tests.final_checks(test_name);
        latency_tests.final_checks(test_name);
        train_tests.final_checks(test_name);
        safety_tests.final_checks(test_name);
        reg_tests.final_checks(test_name);
        restart_tests.final_checks(test_name);
        review_tests.final_checks(test_name);
        review_restart_tests.final_checks(test_name);
        review_predict_tests.final_checks(test_name);
        interface_tests.final_checks(test_name);
        interface_more_tests.final_checks(test_name);
        cover_tests.final_checks(test_name);
        retire_tests.final_checks(test_name);
        hot_loop_tests.final_checks(test_name);
        loop_shape_tests.final_checks(test_name);
        cache_review_tests.final_checks(test_name);
        cache_limit_tests.final_checks(test_name);
        no_follow_tests.final_checks(test_name);
        btb_row_tests.final_checks(test_name);
        redirect_tests.final_checks(test_name);
        rename_tests.final_checks(test_name);
        cached_redirect_tests.final_checks(test_name);
      end
    endcase
  endfunction

  // Reset, released on a falling edge
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    #0.5;
    reset_count++;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    if (first_cycle_requests) begin
      itlb.preset_first_cycle();
      l1i.preset_first_cycle();
      backend.preset_first_cycle_flush();
      fork
        apb.read(12'h004, 1);
      join_none
    end
  endtask

  function automatic void report();
    /*verilator no_inline_task*/
    real rate = run_cycles > 0 ? real'(committed_uops) / real'(run_cycles) : 0.0;
    $display("throughput: %0d committed uops / %0d cycles = %.3f uops per cycle", committed_uops, run_cycles, rate);
    $display("events: %0d mispredicts, %0d flushes, traps: access %0d illegal %0d page %0d hardware %0d, resets %0d, APB %0d, evictions %0d",
             mispredict_count, flush_count, trap_count[CAUSE_FETCH_ACCESS], trap_count[CAUSE_ILLEGAL],
             trap_count[CAUSE_FETCH_PAGE], trap_count[CAUSE_HARDWARE_ERROR], reset_count, apb_accesses, evictions);
    $display("cache share: %0d uops from the micro-op cache / (%0d decode path + %0d micro-op cache) = %.3f, since the last reset",
             probe.cache_count, probe.decode_count, probe.cache_count,
             (probe.decode_count + probe.cache_count) > 0 ?
                 real'(probe.cache_count) / (real'(probe.decode_count) + real'(probe.cache_count)) : 0.0);
    $display("detected micro-op cache errors: %0d", probe.detected_errors);
    $display("port monitor: %0d cycles after a back-end redirect without lanes, %0d first lanes at their targets, %0d target-fault stops, %0d translations dropped at a redirect",
             monitor.empty_after_redirect, monitor.first_lanes_checked, monitor.fault_stops,
             monitor.dropped_translations);
    $display("requests without a response: at most %0d iTLB and %0d L1I, %0d L1I requests checked against their translation",
             monitor.itlb_outstanding_most, monitor.l1i_outstanding_most, monitor.l1i_requests_checked);
    safe_fetch.report();
    cache_tests.report();
    predict_tests.report();
    quality_tests.report();
    bimodal_tests.report();
    override_tests.report();
    safety_tests.report();
    reg_tests.report();
    ecc_tests.report();
    review_tests.report();
    review_restart_tests.report();
    review_predict_tests.report();
    interface_tests.report();
    interface_more_tests.report();
    cover_tests.report();
    retire_tests.report();
    hot_loop_tests.report();
    loop_shape_tests.report();
    cache_review_tests.report();
    cache_limit_tests.report();
    no_follow_tests.report();
    btb_row_tests.report();
    redirect_tests.report();
    rename_tests.report();
    cached_redirect_tests.report();
  endfunction

  initial begin
    longint unsigned limit;
    longint unsigned next_progress;
    int reset_points[$];

    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    $display("test %s", test_name);
    kh_ref_pkg::world_reset();
    reset_generator();
    set_up();

    boot_pc = first_cycle_requests ? JUNK_BOOT_PC : (trace.size() > 0 ? trace[0] : CODE_BASE);
    limit = 200 * longint'(trace.size()) + 20000;
    for (int i = 0; i < mid_resets; i++) reset_points.push_back((i + 1) * trace.size() / (mid_resets + 2));
    next_progress = progress_step;

    // The random start state must reach the block's registers before the first reset
    #0.25;
    if ($test$plusargs("random_start")
        && $isunknown({ifu_itlb_req_valid, ifu_l1i_req_valid, ifu_rename_valid, ifu_rename_uop[0].pc}))
      fail("random start state requested but the block's outputs are unknown before reset");

    if (error_count == 0 && trace.size() > 0) begin
      apply_reset(5);
      fork
        cache_tests.run_events(test_name);
        predict_tests.run_events(test_name);
        quality_tests.run_events(test_name);
        bimodal_tests.run_events(test_name);
        override_tests.run_events(test_name);
        ecc_tests.run_events(test_name);
        latency_tests.run_events(test_name);
        train_tests.run_events(test_name);
        safety_tests.run_events(test_name);
        reg_tests.run_events(test_name);
        restart_tests.run_events(test_name);
        review_tests.run_events(test_name);
        review_restart_tests.run_events(test_name);
        review_predict_tests.run_events(test_name);
        interface_tests.run_events(test_name);
        interface_more_tests.run_events(test_name);
        cover_tests.run_events(test_name);
        retire_tests.run_events(test_name);
        hot_loop_tests.run_events(test_name);
        loop_shape_tests.run_events(test_name);
        cache_review_tests.run_events(test_name);
        cache_limit_tests.run_events(test_name);
        no_follow_tests.run_events(test_name);
        btb_row_tests.run_events(test_name);
        redirect_tests.run_events(test_name);
        rename_tests.run_events(test_name);
        cached_redirect_tests.run_events(test_name);
      join_none
      while ((!backend.done || safety_tests.busy || reg_tests.busy || review_tests.busy || interface_tests.busy
             || interface_more_tests.busy || cover_tests.busy || btb_row_tests.busy || redirect_tests.busy)
             && error_count < max_errors) begin
        @(posedge clk);
        if (committed_uops >= next_progress) begin
          $display("progress: %0d uops committed at cycle %0d, trace position %0d of %0d",
                   committed_uops, run_cycles, backend.committed_position, trace.size());
          next_progress += progress_step;
        end
        if (reset_points.size() > 0 && backend.committed_position >= reset_points[0]) begin
          void'(reset_points.pop_front());
          $display("progress: reset in mid-traffic at cycle %0d", run_cycles);
          #($urandom_range(2400, 100) * 1ps);
          apply_reset($urandom_range(6, 1));
        end
        if (run_cycles > limit) fail($sformatf("cycle limit %0d reached", limit));
      end
      repeat (20) @(posedge clk);
      if (error_count == 0) final_checks();
    end
    else if (error_count == 0) fail("the trace holds no instruction, so nothing was run");

    report();
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
