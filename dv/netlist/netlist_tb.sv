// Netlist testbench

module netlist_tb;
  timeunit 1ns;
  timeprecision 1ps;
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;

  logic clk = 1'b0;
  logic rst_n;
  logic [PC_WIDTH-1:0] boot_pc;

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

  // Control outputs of the block: valid, ready, safe-state, fault and APB
  typedef struct packed {
    logic                      itlb_req_valid;
    logic                      l1i_req_valid;
    logic                      l1i_evict_ready;
    logic [RENAME_WIDTH-1:0]   rename_valid;
    logic [APB_DATA_WIDTH-1:0] apb_prdata;
    logic                      apb_pready;
    logic                      apb_pslverr;
    logic                      sm_fault_valid;
    fault_event_t              sm_fault;
    logic                      sm_fault_pending;
    logic                      sm_safe_state;
  } control_outputs_t;

  control_outputs_t control_outputs;
  assign control_outputs = '{
          itlb_req_valid: ifu_itlb_req_valid,
          l1i_req_valid: ifu_l1i_req_valid,
          l1i_evict_ready: ifu_l1i_evict_ready,
          rename_valid: ifu_rename_valid,
          apb_prdata: ifu_apb_prdata,
          apb_pready: ifu_apb_pready,
          apb_pslverr: ifu_apb_pslverr,
          sm_fault_valid: ifu_sm_fault_valid,
          sm_fault: ifu_sm_fault,
          sm_fault_pending: ifu_sm_fault_pending,
          sm_safe_state: ifu_sm_safe_state
      };

  string test_name;
  bit reset_done;
  longint unsigned known_checks;

  // Every control output is known from the end of reset on, on both clock edges
  task automatic check_known(string when);
    known_checks++;
    if ($isunknown(control_outputs))
      fail($sformatf("%s: control output unknown or floating: %p", when, control_outputs));
  endtask

  always @(posedge clk) if (reset_done) check_known($sformatf("cycle %0d, rising edge", run_cycles));
  always @(negedge clk) if (reset_done) check_known($sformatf("cycle %0d, falling edge", run_cycles));

  // Kernel image and trace from the kernel flow
  function automatic void load_kernel();
    string kernel_name;
    string kernel_dir = "build/kernels";
    string boot_file;
    int handle;
    logic [PC_WIDTH-1:0] entry;

    void'($value$plusargs("kernel_dir=%s", kernel_dir));
    if (!$value$plusargs("kernel=%s", kernel_name)) begin
      fail("netlist test needs +kernel=NAME");
      return;
    end
    if (!kh_ref_pkg::load_image({kernel_dir, "/", kernel_name, ".hex"}))
      fail($sformatf("cannot load the image of %s", kernel_name));
    if (!kh_ref_pkg::load_trace({kernel_dir, "/", kernel_name, ".trace"}))
      fail($sformatf("cannot load the trace of %s", kernel_name));
    trace.delete();
    for (int i = 0; i < kh_ref_pkg::trace_size(); i++) trace.push_back(kh_ref_pkg::trace_pc(i));
    if (trace.size() == 0) fail($sformatf("the trace of %s is empty", kernel_name));
    boot_file = {kernel_dir, "/", kernel_name, ".boot"};
    handle = $fopen(boot_file, "r");
    if (handle == 0 || $fscanf(handle, "%h", entry) != 1) fail($sformatf("cannot read %s", boot_file));
    else if (trace.size() > 0 && entry != trace[0])
      fail($sformatf("entry PC %h differs from the first trace PC %h", entry, trace[0]));
    if (handle != 0) $fclose(handle);
    $display("netlist: kernel %s, %0d committed instructions from %h", kernel_name, trace.size(),
             trace.size() > 0 ? trace[0] : '0);
  endfunction

  initial begin
    longint unsigned limit;
    longint unsigned next_progress;
    int unsigned idle_cycles;

    next_progress = 2000;
    idle_cycles = 1000;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    $display("netlist test %s", test_name);
    kh_ref_pkg::world_reset();
    reset_generator();
    read_knob_plusargs();
    print_knobs();
    load_kernel();
    if (test_name != "kernel" && test_name != "reset_known") fail($sformatf("unknown test %s", test_name));
    boot_pc = trace.size() > 0 ? trace[0] : '0;
    limit = 200 * longint'(trace.size()) + 20000;

    // Reset from power-up: every register of the netlist starts unknown
    rst_n = 1'b0;
    reset_count++;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_done = 1;
    check_known("reset release");
    $display("netlist: reset released at %t", $time);

    if (test_name == "reset_known") begin
      // Idle inputs after reset: the block fetches from the boot PC and the models answer
      repeat (idle_cycles) @(posedge clk);
      require(known_checks >= 2 * idle_cycles, "control outputs checked on every edge after reset");
    end else if (error_count == 0) begin
      while (!backend.done && error_count < max_errors) begin
        @(posedge clk);
        if (committed_uops >= next_progress) begin
          $display("progress: %0d uops committed at cycle %0d, trace position %0d of %0d", committed_uops,
                   run_cycles, backend.committed_position, trace.size());
          next_progress += 2000;
        end
        if (run_cycles > limit) fail($sformatf("cycle limit %0d reached", limit));
      end
      repeat (20) @(posedge clk);
      if (error_count == 0) begin
        require(committed_uops > 0, "some uops committed");
        require(backend.committed_position >= trace.size(), "the whole trace committed");
        safety.final_checks();
      end
    end

    $display("netlist: %0d committed uops in %0d cycles, %0d control output checks", committed_uops,
             run_cycles, known_checks);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
