// Interface rule tests

module kh_interface_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  // Fault sources and severities of the interface specification
  localparam int unsigned SOURCE_REQUEST = 13;
  localparam int unsigned SOURCE_PIN = 14;
  localparam int unsigned SOURCE_ERROR_LIMIT = 11;
  localparam int unsigned SOURCE_BIMODAL = 2;
  localparam int unsigned STUCK_ROW = 5;
  localparam int unsigned STUCK_BIT = 1;
  localparam int unsigned SOURCE_RETIRE_LIMIT = 12;
  localparam int unsigned BTB_STUCK_ROW = 7;
  localparam int unsigned BTB_STUCK_BIT = kh_bpu_pkg::BTB_CODE_WIDTH * 2 + 20;
  localparam int unsigned FATAL = 3;
  localparam int unsigned EXIT_LIMIT = 10;
  localparam int unsigned PASS_OPERATIONS = 57_280;
  localparam logic [31:0] ERROR_LIMIT_PATTERN = 32'h0005_0007;

  // With rename always ready, the uops of a lookup checked by the notice cycle reach rename well
  // within the first bound. The line's first new uop must come within the second.
  localparam int unsigned OLD_UOP_LIMIT = 500;
  localparam int unsigned NEW_UOP_LIMIT = 3000;
  localparam int unsigned NOTICE_TRIALS = 12;
  localparam logic [PC_WIDTH-1:0] NOTICE_LINE = 40'h00_8000_2000;
  localparam int unsigned CORRECTED_PERMILLE = 300;
  localparam int unsigned ENABLE_WINDOW = 4000;
  localparam int unsigned INIT_CYCLES = 1025;
  localparam int unsigned FETCH_SLOTS = 8;
  localparam int unsigned SMALLEST_INTERVAL = 1024;
  localparam int unsigned FAST_INTERVAL = 1024;
  localparam int unsigned DECODER_MEETS = 3;
  localparam int unsigned HALTED_TRIALS = 5;
  localparam int unsigned HALTED_ENTRY_LIMIT = 20;

  // Pin raised in cycle 0: synchronized in cycle 2, bit set at its end, event two cycles later
  localparam int unsigned EARLIEST_PIN_EVENT = 4;

  string active_test;
  bit busy;
  bit finished;
  int unsigned checks;
  int unsigned trials;

  // Cycle count, as the safety tests count it
  longint unsigned cycle;

  // Fault events seen at the port
  longint unsigned event_first_valid[int];
  bit last_event_valid;

  // First cycle after reset
  bit first_cycle_watch;
  int unsigned first_cycle_edges;

  // iTLB requests that start after a cycle
  longint unsigned watch_from;
  bit watch_request;
  bit request_seen;
  logic [PC_WIDTH-1:0] request_vaddr;
  longint unsigned request_cycle;
  bit itlb_held;
  bit itlb_new;
  logic [PC_WIDTH-1:0] redirect_target;
  longint unsigned redirect_cycle;
  logic [PC_WIDTH-1:0] target_at_request;
  longint unsigned redirect_cycle_at_request;

  // Results of the event trials
  int unsigned chosen_cycle_trials;
  int unsigned dropped_trials;
  int unsigned ready_trials;
  int unsigned redirect_trials;

  // Eviction notice trials
  bit notice_armed;
  bit notice_taken;
  longint unsigned notice_cycle;
  logic [31:0] old_inst[logic [PC_WIDTH-1:0]];
  logic [31:0] new_inst[logic [PC_WIDTH-1:0]];
  bit new_seen;
  longint unsigned first_new_cycle;
  int unsigned old_after_notice;
  int unsigned notice_trials_done;
  int unsigned trials_with_old_after;
  int unsigned old_uops_total;
  int unsigned new_uops_total;

  // Cycles since the last reset, for the ready outputs
  longint unsigned cycles_out_of_reset;

  // Prediction and micro-op cache enables
  bit enable_watch;
  int unsigned branches_watched;
  int unsigned branches_taken;
  int unsigned jalr_watched;
  bit init_watch;

  // Fetch stopped behind a target fault
  bit fault_stop;
  longint unsigned fault_redirect_cycle;
  logic [PC_WIDTH-1:0] fault_redirect_target;
  int unsigned fault_redirects;
  int unsigned requests_after_fault;
  int unsigned requests_seen;

  // L1I requests behind a faulting translation
  bit id_faulted[1 << FETCH_ID_WIDTH];
  bit l1i_held;
  int unsigned faulting_translations;
  int unsigned l1i_requests_seen;

  // Exit placed against a back-end redirect
  int unsigned exit_trials;

  // Outputs against inputs changed inside a cycle, and requests outstanding
  int unsigned flip_cycles;
  int unsigned itlb_outstanding;
  int unsigned l1i_outstanding;
  int unsigned itlb_outstanding_most;
  int unsigned l1i_outstanding_most;

  // BIST enable and slot interval
  int unsigned slot_gaps;

  // Error limit and pin as causes, timed by the controller's cause nets
  bit cause_watch;
  bit limit_cause_seen;
  bit pin_cause_seen;
  longint unsigned limit_cause_cycle;
  longint unsigned pin_cause_cycle;
  int unsigned coincident_trials;
  int unsigned limit_trials;

  // Decoder redirects met by a back-end redirect or a safe-state restart
  bit decoder_watch;
  int unsigned backend_meets;
  int unsigned restart_meets;
  int unsigned decoder_redirects;

  // Commit updates naming a younger entry, and requests behind a trap uop
  int unsigned younger_commits;
  int unsigned halted_trials;

  // BIST hard fault and register request as causes
  bit bist_watch;
  bit bist_cause_seen;
  bit request_cause_seen;
  longint unsigned bist_cause_cycle;
  longint unsigned request_cause_cycle;
  int unsigned bist_coincident_trials;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"meet_first_cycle", "meet_two_causes", "meet_request_reenable", "meet_event_clear",
                        "meet_redirect_entry", "meet_evict_lookup", "l1i_corrected", "control_enables",
                        "target_fault_stop", "itlb_fault_no_l1i", "meet_redirect_exit", "ports_independent",
                        "bist_controls", "meet_limit_pin", "meet_decoder_redirect", "meet_commit_younger",
                        "meet_entry_halted", "meet_bist_request", "meet_retire_request"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    busy = 1;
    // Tests that end in safe state, whose fetch is slow, keep the trace short
    tb.trace_length = name inside {"meet_request_reenable", "meet_redirect_exit", "meet_evict_lookup", "bist_controls"} ?
        60000 : 10000;
    if (name == "control_enables") tb.trace_length = 20000;
    mispredict_max_delay = 8;
    if (name == "l1i_corrected") tb.trace_length = 8000;
    if (name == "meet_redirect_exit") mispredict_max_delay = 20;
    if (name == "meet_commit_younger") begin
      tb.trace_length = 8000;
      busy = 0;
    end
    if (name == "meet_entry_halted") commit_latency = 150;
    if (name == "meet_decoder_redirect") begin
      flush_permille = 40;
      flush_pair_permille = 5;
    end
    if (name inside {"meet_limit_pin", "meet_bist_request", "meet_retire_request"}) begin
      l1i_max_latency = 1;
      l1i_ready_percent = 100;
      itlb_max_latency = 1;
      itlb_ready_percent = 100;
      mispredict_max_delay = 1;
    end
    if (name == "ports_independent") begin
      tb.trace_length = 6000;
      l1i_max_latency = 40;
      l1i_ready_percent = 70;
      itlb_max_latency = 20;
      itlb_ready_percent = 70;
      rename_stall_percent = 30;
      rename_burst_percent = 30;
      flush_permille = 5;
      evict_percent = 5;
      busy = 0;
    end
    if (name == "itlb_fault_no_l1i") begin
      tb.trace_length = 3000;
      busy = 0;
    end
    if (name == "target_fault_stop") begin
      tb.trace_length = 8000;
      target_fault_permille = 40;
      busy = 0;
    end
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    case (name)
      "meet_redirect_entry", "meet_decoder_redirect", "meet_commit_younger":
        tb.random_program(tb.make_mix(30, 20, 0, 60), 0);
      "meet_entry_halted": tb.random_program(tb.make_mix(30, 8, 3, 60), 0);
      "meet_evict_lookup": notice_program();
      "itlb_fault_no_l1i": begin
        tb.random_program(tb.make_mix(30, 10, 0, 50), 1, 16384);
        tb.inject_faults(0, 0, 0, 0, 0, 40, 1, 1);
      end
      "l1i_corrected": begin
        tb.random_program(tb.make_mix(30, 12, 0, 60), $urandom_range(1, 0));
        corrected_chunks();
      end
      default: tb.random_program(tb.make_mix(30, 12, 0, 70), 0);
    endcase
    return 1;
  endfunction

  // One dense window and its closing branch in one 64-byte line, run in rounds
  function automatic void notice_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] start;
    logic [PC_WIDTH-1:0] exit_jump;
    int uops[$];
    uops.push_back(8);
    region_low = NOTICE_LINE;
    exit_jump = build_dense_loop(NOTICE_LINE, uops, start);
    patch_jump(exit_jump, start);
    region_high = NOTICE_LINE + 64;
    trace.delete();
    while (trace.size() < 140000) void'(append_loop(start, pick(20, 40), '0));
  endfunction

  // Persistent and one-time corrected status on a share of the chunks
  function automatic void corrected_chunks();
    /*verilator no_inline_task*/
    for (logic [PC_WIDTH-1:0] va = region_low; va < region_high; va += 8)
      if (fetchable(va) && $urandom_range(999, 0) < CORRECTED_PERMILLE)
        kh_ref_pkg::set_chunk_status(pa_of(va), L1I_CORRECTED, $urandom_range(1, 0));
  endfunction

  function automatic int event_key(int unsigned source, int unsigned severity);
    /*verilator no_inline_task*/
    return 4 * source + severity;
  endfunction

  // Port observation
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // First cycle of each event, keyed by source and severity
      if (tb.ifu_sm_fault_valid === 1'b1 && !last_event_valid) begin
        automatic int key = event_key(tb.ifu_sm_fault.source, tb.ifu_sm_fault.severity);
        if (!event_first_valid.exists(key)) event_first_valid[key] = cycle - 1;
      end
      last_event_valid = tb.ifu_sm_fault_valid === 1'b1 && tb.sm_ifu_fault_ready !== 1'b1;

      // First iTLB request that starts after the watched cycle
      if (watch_request && !request_seen && tb.ifu_itlb_req_valid && !itlb_held && cycle - 1 > watch_from) begin
        request_seen = 1;
        request_vaddr = tb.ifu_itlb_req_vaddr;
        request_cycle = cycle - 1;
        target_at_request = redirect_target;
        redirect_cycle_at_request = redirect_cycle;
      end
      if (tb.be_ifu_redirect_valid) begin
        redirect_target = tb.be_ifu_redirect.target;
        redirect_cycle = cycle - 1;
      end
      itlb_new = tb.ifu_itlb_req_valid && !itlb_held;
      itlb_held = tb.ifu_itlb_req_valid && !tb.itlb_ifu_req_ready;

      // Ready outputs high from the second cycle after reset on
      cycles_out_of_reset++;
      if (active_test != "" && cycles_out_of_reset >= 2) begin
        if (tb.ifu_l1i_evict_ready !== 1'b1) fail($sformatf("cycle %0d: ifu_l1i_evict_ready is %b after the first cycle after reset", cycle - 1, tb.ifu_l1i_evict_ready));
        if (tb.ifu_apb_pready !== 1'b1) fail($sformatf("cycle %0d: ifu_apb_pready is %b after the first cycle after reset", cycle - 1, tb.ifu_apb_pready));
      end

      // Eviction notice of the watched line, and the line's uops that rename takes
      if (notice_armed && tb.l1i_ifu_evict_valid && tb.ifu_l1i_evict_ready
          && tb.l1i_ifu_evict_paddr == pa_of(NOTICE_LINE)) begin
        notice_armed = 0;
        notice_taken = 1;
        notice_cycle = cycle - 1;
      end
      if (notice_taken && tb.rename_ifu_ready && !tb.be_ifu_redirect_valid)
        for (int lane = 0; lane < RENAME_WIDTH; lane++)
          if (tb.ifu_rename_valid[lane]) watch_notice_uop(tb.ifu_rename_uop[lane]);

      // No new iTLB request from a target-fault redirect to the next redirect
      if (active_test == "target_fault_stop") begin
        if (itlb_new) requests_seen++;
        if (fault_stop && itlb_new && !tb.be_ifu_redirect_valid) begin
          requests_after_fault++;
          fail($sformatf("cycle %0d: iTLB request for %h after the target-fault redirect to %h in cycle %0d", cycle - 1,
                         tb.ifu_itlb_req_vaddr, fault_redirect_target, fault_redirect_cycle));
        end
        if (tb.be_ifu_redirect_valid) begin
          fault_stop = tb.be_ifu_redirect.target_fault != TARGET_FAULT_NONE;
          if (fault_stop) begin
            fault_redirects++;
            fault_redirect_cycle = cycle - 1;
            fault_redirect_target = tb.be_ifu_redirect.target;
          end
        end
      end

      // Requests without a response, from the transfers and the in-order responses
      if (active_test == "ports_independent") begin
        if (tb.ifu_itlb_req_valid && tb.itlb_ifu_req_ready) itlb_outstanding++;
        if (tb.itlb_ifu_resp_valid) itlb_outstanding--;
        if (tb.ifu_l1i_req_valid && tb.l1i_ifu_req_ready) l1i_outstanding++;
        if (tb.l1i_ifu_resp_valid) l1i_outstanding--;
        if (itlb_outstanding > itlb_outstanding_most) itlb_outstanding_most = itlb_outstanding;
        if (l1i_outstanding > l1i_outstanding_most) l1i_outstanding_most = l1i_outstanding;
        if (itlb_outstanding > FETCH_SLOTS || l1i_outstanding > FETCH_SLOTS)
          fail($sformatf("cycle %0d: %0d iTLB and %0d L1I requests without a response, at most %0d are allowed", cycle - 1,
                         itlb_outstanding, l1i_outstanding, FETCH_SLOTS));
      end

      // No L1I request with the ID of a translation that faulted, until the ID is used again
      if (active_test == "itlb_fault_no_l1i") begin
        if (tb.ifu_l1i_req_valid && !l1i_held) begin
          l1i_requests_seen++;
          if (id_faulted[tb.ifu_l1i_req_id])
            fail($sformatf("cycle %0d: L1I request for %h with ID %0d, whose translation faulted", cycle - 1,
                           tb.ifu_l1i_req_paddr, tb.ifu_l1i_req_id));
        end
        if (tb.ifu_itlb_req_valid && tb.itlb_ifu_req_ready) id_faulted[tb.ifu_itlb_req_id] = 0;
        if (tb.itlb_ifu_resp_valid && (tb.itlb_ifu_resp_page_fault || tb.itlb_ifu_resp_access_fault)) begin
          id_faulted[tb.itlb_ifu_resp_id] = 1;
          faulting_translations++;
        end
      end
      l1i_held = tb.ifu_l1i_req_valid && !tb.l1i_ifu_req_ready;

      // First cycle of the error-limit and pin causes
      if (cause_watch) begin
        if (!limit_cause_seen && tb.dut.u_safety.cause_limit === 1'b1) begin
          limit_cause_seen = 1;
          limit_cause_cycle = cycle - 1;
        end
        if (!pin_cause_seen && tb.dut.u_safety.cause_pin === 1'b1) begin
          pin_cause_seen = 1;
          pin_cause_cycle = cycle - 1;
        end
      end

      // First cycle of the BIST hard-fault and register-request causes
      if (bist_watch) begin
        if (!bist_cause_seen && (active_test == "meet_retire_request" ? tb.dut.u_safety.cause_retire === 1'b1 :
                                                                         tb.dut.u_safety.cause_bist === 1'b1)) begin
          bist_cause_seen = 1;
          bist_cause_cycle = cycle - 1;
        end
        if (!request_cause_seen && tb.dut.u_safety.cause_request === 1'b1) begin
          request_cause_seen = 1;
          request_cause_cycle = cycle - 1;
        end
      end

      // Decoder redirects at the FTQ's input against the back-end and safe-state restarts
      if (decoder_watch && tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1) begin
        decoder_redirects++;
        if (tb.be_ifu_redirect_valid) backend_meets++;
        if (tb.dut.u_ftq.safety_ftq_restart_valid === 1'b1) restart_meets++;
      end

      // Prediction off during the init sweep
      if (init_watch && cycles_out_of_reset > INIT_CYCLES) init_watch = 0;

      // Prediction and cache use while both are off
      if ((enable_watch || init_watch) && tb.rename_ifu_ready && !tb.be_ifu_redirect_valid)
        for (int lane = 0; lane < RENAME_WIDTH; lane++)
          if (tb.ifu_rename_valid[lane]) watch_disabled_uop(tb.ifu_rename_uop[lane]);

      // Ready outputs in the first two cycles after reset
      if (first_cycle_watch) begin
        first_cycle_edges++;
        if (first_cycle_edges == 1) begin
          expect_bit("ifu_apb_pready in the first cycle after reset", tb.ifu_apb_pready, 1'b0);
          expect_bit("ifu_l1i_evict_ready in the first cycle after reset", tb.ifu_l1i_evict_ready, 1'b0);
        end else if (first_cycle_edges == 2) begin
          expect_bit("ifu_apb_pready in the access phase after a setup phase in the first cycle", tb.ifu_apb_pready, 1'b1);
          expect_bit("ifu_l1i_evict_ready in the second cycle after reset", tb.ifu_l1i_evict_ready, 1'b1);
          expect_bit("eviction notice of the first cycle still shown in the second", tb.l1i_ifu_evict_valid, 1'b1);
          first_cycle_watch = 0;
        end
      end
    end else begin
      itlb_held = 0;
      last_event_valid = 0;
      cycles_out_of_reset = 0;
      fault_stop = 0;
      l1i_held = 0;
      id_faulted = '{default: 0};
      itlb_outstanding = 0;
      l1i_outstanding = 0;
    end
  end

  // A uop of the noticed line: old bytes only from lookups checked by the notice, so never after a
  // uop of the new bytes, and never long after the notice
  function automatic void watch_notice_uop(uop_t uop);
    /*verilator no_inline_task*/
    if (!old_inst.exists(uop.pc) || uop.trap) return;
    if (uop.inst == new_inst[uop.pc]) begin
      if (!new_seen) first_new_cycle = cycle - 1;
      new_seen = 1;
      new_uops_total++;
    end else if (uop.inst == old_inst[uop.pc]) begin
      old_after_notice++;
      old_uops_total++;
      if (new_seen)
        fail($sformatf("cycle %0d: old uop at %h (%h) after a new uop of the line noticed in cycle %0d, so a lookup after the notice hit",
                       cycle - 1, uop.pc, uop.inst, notice_cycle));
      if (cycle - 1 > notice_cycle + OLD_UOP_LIMIT)
        fail($sformatf("cycle %0d: old uop at %h, %0d cycles after the notice of its line in cycle %0d", cycle - 1, uop.pc,
                       cycle - 1 - notice_cycle, notice_cycle));
    end
  endfunction

  // A uop taken while prediction and the micro-op cache are off
  function automatic void watch_disabled_uop(uop_t uop);
    /*verilator no_inline_task*/
    if (uop.trap) return;
    if (uop.cfi == CFI_BRANCH) branches_watched++;
    if (uop.cfi inside {CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN}) jalr_watched++;
    if (uop.cfi inside {CFI_BRANCH, CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN} && uop.pred_taken) begin
      branches_taken++;
      fail($sformatf("cycle %0d: uop at %h (%s) has pred_taken set with PREDICT_ENABLE clear", cycle - 1, uop.pc,
                     uop.cfi.name()));
    end
  endfunction

  function automatic void expect_bit(string what, logic seen, logic expected);
    /*verilator no_inline_task*/
    checks++;
    if (seen !== expected) fail($sformatf("cycle %0d: %s is %b, expected %b", cycle, what, seen, expected));
  endfunction

  function automatic void expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    /*verilator no_inline_task*/
    checks++;
    if (seen !== expected) fail($sformatf("cycle %0d: %s: read %0h, expected %0h", cycle, what, seen, expected));
  endfunction

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic rd(string register, output logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of(register), value);
  endtask

  task automatic wr(string register, logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of(register), value, 4'b1111);
  endtask

  // Write whose setup phase is the current cycle, so its access phase is the next
  task automatic wr_now(string register, logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of(register), value, 4'b1111, 1);
  endtask

  task automatic field(string register, string name, output logic [31:0] value);
    /*verilator no_inline_task*/
    logic [31:0] raw;
    rd(register, raw);
    value = get(raw, register, name);
  endtask

  task automatic fresh_reset();
    tb.safety.set_pin(0);
    // Assert reset away from a clock edge, as the outputs must fall with it
    #0.7;
    tb.apply_reset(3);
    event_first_valid.delete();
  endtask

  // Pin pulse of one cycle, raised in the current cycle away from the edges
  task automatic pin_pulse();
    /*verilator no_inline_task*/
    #0.6;
    tb.safety.pin_driven = 1;
    tb.safety.safe_request_async = 1'b1;
    @(posedge clk);
    #0.6;
    tb.safety.safe_request_async = 1'b0;
  endtask

  // Drain every queued event, clear every sticky bit, then hold ready low
  task automatic quiet_events(string label);
    /*verilator no_inline_task*/
    logic [31:0] value;
    tb.safety.ready_percent = 100;
    tb.safety.hold_ready = 0;
    wait_cycles(20);
    wr("ERROR_STATUS_0", 32'hFFFF_FFFF);
    wr("ERROR_STATUS_1", 32'hFFFF_FFFF);
    wait_cycles(20);
    field("STATUS", "EVENT_QUEUED", value);
    expect_value({label, ": STATUS.EVENT_QUEUED after the drain"}, value, 0);
    expect_bit({label, ": ifu_sm_fault_valid after the drain"}, tb.ifu_sm_fault_valid, 1'b0);
    tb.safety.hold_ready = 1;
    wait_cycles(3);
    event_first_valid.delete();
  endtask

  // Register write and eviction notice in the first cycle after reset
  task automatic first_cycle_test();
    logic [31:0] value;
    for (int trial = 0; trial < 3 && error_count == 0; trial++) begin
      // Assert reset away from a clock edge; the call returns in the first cycle after reset
      if (trial > 0) begin
        #0.7;
        tb.apply_reset(3);
      end
      // First cycle after reset: ready on the iTLB and L1I, a notice and a write's setup phase
      first_cycle_edges = 0;
      first_cycle_watch = 1;
      tb.itlb.preset_first_cycle();
      tb.l1i.preset_first_cycle();
      wr_now("ERROR_LIMIT", ERROR_LIMIT_PATTERN ^ trial);
      wait_cycles(4);
      checks++;
      if (first_cycle_watch || first_cycle_edges != 2) fail("the first two cycles after reset were not observed");
      field("ERROR_LIMIT", "CORRECTED_LIMIT", value);
      expect_value("ERROR_LIMIT.CORRECTED_LIMIT written from the first cycle after reset", value,
                   get(ERROR_LIMIT_PATTERN ^ trial, "ERROR_LIMIT", "CORRECTED_LIMIT"));
      field("ERROR_LIMIT", "DETECTED_LIMIT", value);
      expect_value("ERROR_LIMIT.DETECTED_LIMIT written from the first cycle after reset", value,
                   get(ERROR_LIMIT_PATTERN ^ trial, "ERROR_LIMIT", "DETECTED_LIMIT"));
      wr("ERROR_LIMIT", 0);
      trials++;
      wait_cycles(1500);
    end
  endtask

  // REQUEST write and synchronized pin rise at an offset in cycles; both causes set their bits
  task automatic two_causes_trial(int offset);
    logic [31:0] value;
    longint unsigned from;
    int unsigned expected_source = offset <= 0 ? SOURCE_PIN : SOURCE_REQUEST;
    string label = $sformatf("REQUEST and pin %0d cycles apart", offset);
    fresh_reset();
    wait_cycles(1200);
    from = tb.safety.cycle;
    @(posedge clk);
    #0.1;
    // The write's access phase is cycle 6 and the pin's synchronized rise cycle 6 + offset
    fork
      begin
        repeat (5) @(posedge clk);
        wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
      end
      begin
        repeat (4 + offset) @(posedge clk);
        #0.5;
        tb.safety.pin_driven = 1;
        tb.safety.safe_request_async = 1'b1;
      end
    join
    wait_cycles(200);
    rd("SAFE_STATUS", value);
    expect_value({label, ": SAFE_STATUS.SAFE_STATE"}, get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
    expect_value({label, ": SAFE_STATUS.ENTRIES"}, get(value, "SAFE_STATUS", "ENTRIES"), 1);
    expect_value({label, ": SAFE_STATUS.SOURCE"}, get(value, "SAFE_STATUS", "SOURCE"), expected_source);
    rd("ERROR_STATUS_1", value);
    expect_value({label, ": ERROR_STATUS_1.PIN fatal bit"}, get(value, "ERROR_STATUS_1", "PIN") >> 3, 1);
    expect_value({label, ": ERROR_STATUS_1.REQUEST fatal bit"}, get(value, "ERROR_STATUS_1", "REQUEST") >> 3, 1);
    expect_value({label, ": fatal events of the pin"}, tb.safety.count_events(SOURCE_PIN, FATAL, from), 1);
    expect_value({label, ": fatal events of the register request"}, tb.safety.count_events(SOURCE_REQUEST, FATAL, from), 1);
    expect_bit({label, ": ifu_sm_fault_pending"}, tb.ifu_sm_fault_pending, 1'b1);
    expect_bit({label, ": ifu_sm_safe_state"}, tb.ifu_sm_safe_state, 1'b1);
    trials++;
    tb.safety.set_pin(0);
  endtask

  task automatic two_causes_test();
    for (int offset = -1; offset <= 1 && error_count == 0; offset++) two_causes_trial(offset);
    tb.safety.release_pin();
    wait_cycles(1000);
  endtask

  // SAFE_CONTROL written with REQUEST and REENABLE together, outside and inside safe state
  task automatic request_reenable_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] both;
    longint unsigned from;
    longint unsigned start;
    int unsigned falls;
    both = field_bits("SAFE_CONTROL", "REQUEST") | field_bits("SAFE_CONTROL", "REENABLE");
    tb.safety_tests.wait_init();
    wait_cycles(2000);

    $display("progress: REQUEST and REENABLE together outside safe state");
    wr("SAFE_CONTROL", both);
    #0.1;
    tb.safety_tests.measure_entry("REQUEST with REENABLE", tb.safety_tests.request_access_cycle);
    rd("SAFE_STATUS", value);
    expect_value("SAFE_STATUS.SOURCE after REQUEST with REENABLE", get(value, "SAFE_STATUS", "SOURCE"), SOURCE_REQUEST);
    expect_value("SAFE_STATUS.ENTRIES after REQUEST with REENABLE", get(value, "SAFE_STATUS", "ENTRIES"), 1);
    expect_value("SAFE_STATUS.REENABLE after REQUEST with REENABLE", get(value, "SAFE_STATUS", "REENABLE"), 0);
    field("SAFE_CONTROL", "REENABLE", value);
    expect_value("SAFE_CONTROL.REENABLE after REQUEST with REENABLE", value, 0);
    field("SAFE_CONTROL", "REQUEST", value);
    expect_value("SAFE_CONTROL.REQUEST reads 0", value, 0);

    $display("progress: waiting for a clean pass in safe state");
    start = cycle;
    value = 0;
    while (value == 0 && cycle - start < 4 * PASS_OPERATIONS && error_count == 0) begin
      wait_cycles(256);
      field("SAFE_STATUS", "CLEAN_PASS", value);
    end
    expect_value("SAFE_STATUS.CLEAN_PASS within four pass lengths", value, 1);
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE after a clean pass with no REENABLE on its own", value, 1);

    $display("progress: REQUEST and REENABLE together in safe state after a clean pass");
    wr("ERROR_STATUS_1", field_bits("ERROR_STATUS_1", "REQUEST"));
    field("ERROR_STATUS_1", "REQUEST", value);
    expect_value("ERROR_STATUS_1.REQUEST cleared before the second write", value, 0);
    from = tb.safety.cycle;
    falls = tb.safety.safe_falls.size();
    wr("SAFE_CONTROL", both);
    wait_cycles(300);
    expect_value("safe-state exits after REQUEST with REENABLE in safe state", tb.safety.safe_falls.size(), falls);
    rd("SAFE_STATUS", value);
    expect_value("SAFE_STATUS.SAFE_STATE after REQUEST with REENABLE in safe state", get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
    expect_value("SAFE_STATUS.REENABLE after REQUEST with REENABLE in safe state", get(value, "SAFE_STATUS", "REENABLE"), 0);
    expect_value("SAFE_STATUS.ENTRIES after a cause in safe state", get(value, "SAFE_STATUS", "ENTRIES"), 1);
    expect_value("SAFE_STATUS.SOURCE after a cause in safe state", get(value, "SAFE_STATUS", "SOURCE"), SOURCE_REQUEST);
    expect_value("SAFE_STATUS.CLEAN_PASS after a request in safe state", get(value, "SAFE_STATUS", "CLEAN_PASS"), 1);
    field("ERROR_STATUS_1", "REQUEST", value);
    expect_value("ERROR_STATUS_1.REQUEST fatal bit after a request in safe state", value >> 3, 1);
    expect_value("fatal events of the request in safe state", tb.safety.count_events(SOURCE_REQUEST, FATAL, from), 1);

    $display("progress: REENABLE alone");
    start = cycle;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_cycles(EXIT_LIMIT);
    expect_value("safe-state exits within 10 cycles of REENABLE alone", tb.safety.safe_falls.size(), falls + 1);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after the exit", value, 1);
    trials++;
    wait_cycles(2000);
  endtask

  // W1C of the pin's fatal bit placed around its event's choice, with ready held low
  task automatic event_clear_trial(int clear_cycle, output bit presented, output bit kept, output longint unsigned first);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned pulse;
    longint unsigned from;
    int key = event_key(SOURCE_PIN, FATAL);
    quiet_events($sformatf("clear at cycle %0d", clear_cycle));
    from = tb.safety.cycle;
    @(posedge clk);
    #0.1;
    pulse = cycle;
    fork
      pin_pulse();
      if (clear_cycle > 0) begin
        repeat (clear_cycle - 1) @(posedge clk);
        wr_now("ERROR_STATUS_1", field_bits("ERROR_STATUS_1", "PIN"));
      end
    join
    wait_cycles(40);
    presented = event_first_valid.exists(key);
    first = presented ? event_first_valid[key] - pulse : 0;
    field("ERROR_STATUS_1", "PIN", value);
    kept = value >> 3;
    tb.safety.hold_ready = 0;
    wait_cycles(20);
    expect_value($sformatf("events of the pin taken after a clear at cycle %0d", clear_cycle),
                 tb.safety.count_events(SOURCE_PIN, FATAL, from), presented);
    $display("progress: pin pulse in cycle 0, clear in cycle %0d: event %s%s, fatal bit %s", clear_cycle,
             presented ? "presented from cycle " : "dropped", presented ? $sformatf("%0d", first) : "",
             kept ? "set" : "clear");
  endtask

  // Ready taking a presented event in the cycles around a new fault
  task automatic ready_trial(int ready_cycle);
    /*verilator no_inline_task*/
    longint unsigned from;
    longint unsigned pulse;
    int pin_key = event_key(SOURCE_PIN, FATAL);
    quiet_events($sformatf("ready in cycle %0d", ready_cycle));
    from = tb.safety.cycle;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(20);
    expect_bit($sformatf("ready in cycle %0d: request event presented while ready is low", ready_cycle),
               tb.ifu_sm_fault_valid, 1'b1);
    @(posedge clk);
    #0.1;
    pulse = cycle;
    tb.safety.ready_percent = 100;
    fork
      pin_pulse();
      begin
        // Ready is driven at an edge, so it is released one edge before its cycle
        repeat (ready_cycle - 1) @(posedge clk);
        #0.1;
        tb.safety.hold_ready = 0;
      end
    join
    wait_cycles(40);
    expect_value($sformatf("ready in cycle %0d: request events taken", ready_cycle),
                 tb.safety.count_events(SOURCE_REQUEST, FATAL, from), 1);
    expect_value($sformatf("ready in cycle %0d: pin events taken", ready_cycle),
                 tb.safety.count_events(SOURCE_PIN, FATAL, from), 1);
    checks++;
    if (!event_first_valid.exists(pin_key) || event_first_valid[pin_key] - pulse < EARLIEST_PIN_EVENT)
      fail($sformatf("ready in cycle %0d: the pin's event was not presented, or presented before cycle %0d",
                     ready_cycle, EARLIEST_PIN_EVENT));
    ready_trials++;
  endtask

  task automatic event_clear_test();
    /*verilator no_inline_task*/
    bit presented;
    bit kept;
    longint unsigned first;
    longint unsigned latency;
    bit set_prefix = 1;
    tb.safety_tests.wait_init();
    wait_cycles(1000);
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(200);

    // Latency of the pin's event with no clear
    event_clear_trial(0, presented, kept, latency);
    checks++;
    if (!presented) begin
      fail("a pin pulse in safe state presented no event");
      return;
    end
    $display("progress: a pin pulse raised in cycle 0 presents its event from cycle %0d", latency);
    checks++;
    if (latency < EARLIEST_PIN_EVENT)
      fail($sformatf("the pin's event came %0d cycles after the pulse, before cycle %0d, in which ifu_sm_fault_pending can first show its bit",
                     latency, EARLIEST_PIN_EVENT));

    // Clears from the pulse's own cycle to two cycles after the event's first cycle
    for (int clear_cycle = 1; clear_cycle <= int'(latency) + 2 && error_count == 0; clear_cycle++) begin
      event_clear_trial(clear_cycle, presented, kept, first);
      trials++;
      checks++;
      if (clear_cycle >= int'(latency) - 1 && !presented)
        fail($sformatf("a W1C in cycle %0d, at or after the choice of an event presented from cycle %0d, dropped it",
                       clear_cycle, latency));
      if (presented && !kept && clear_cycle < int'(latency) - 1)
        fail($sformatf("a W1C in cycle %0d cleared the bit before its event's choice in cycle %0d, and the event was still presented",
                       clear_cycle, latency - 1));
      if (!presented && kept)
        fail($sformatf("a W1C in cycle %0d left the bit set, and its event was never presented", clear_cycle));
      if (kept && !set_prefix)
        fail($sformatf("a W1C in cycle %0d left the bit set after an earlier clear had removed it", clear_cycle));
      if (!kept) set_prefix = 0;
      if (clear_cycle == int'(latency) - 1 && presented) chosen_cycle_trials++;
      if (!presented && !kept) dropped_trials++;
    end

    // Ready taking the held request event while the pin's fault is recorded
    for (int ready_cycle = int'(latency) - 4; ready_cycle <= int'(latency) && error_count == 0; ready_cycle++)
      if (ready_cycle >= 1) ready_trial(ready_cycle);

    tb.safety.hold_ready = 0;
    tb.safety.ready_percent = 50;
    tb.safety.release_pin();
    wait_cycles(500);
  endtask

  // REQUEST whose access phase falls from three cycles before to the cycle of a back-end mispredict
  task automatic redirect_entry_test();
    localparam int LEAD = 4;
    for (int offset = -3; offset <= 0 && error_count == 0; offset++) begin
      bit done_trial = 0;
      int attempts = 0;
      while (!done_trial && error_count == 0 && attempts < 50) begin
        longint unsigned predicted;
        bit found = 0;
        longint unsigned start;
        attempts++;
        fresh_reset();
        tb.safety_tests.wait_init();
        wait_cycles(500);

        // Mispredict that the back end drives LEAD cycles from now
        start = cycle;
        while (!found && cycle - start < 20000) begin
          @(negedge clk);
          if (tb.backend.mispredict_pending && tb.backend.mode == tb.backend.MODE_WRONG_PATH
              && tb.backend.mispredict_cycle == tb.backend.cycle + LEAD)
            found = 1;
        end
        if (!found) continue;
        predicted = cycle + LEAD;
        watch_from = predicted;
        request_seen = 0;
        watch_request = 1;
        repeat (LEAD + offset - 1) @(posedge clk);
        wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
        #0.1;
        if (longint'(tb.safety_tests.request_access_cycle) != longint'(predicted) + offset) begin
          $display("progress: redirect trial %0d: request in cycle %0d, expected %0d; retried", offset,
                   tb.safety_tests.request_access_cycle, longint'(predicted) + offset);
          watch_request = 0;
          continue;
        end
        wait_cycles(4);
        if (tb.safety_tests.last_redirect_cycle != predicted) begin
          $display("progress: redirect trial %0d: redirect in cycle %0d, expected %0d; retried", offset,
                   tb.safety_tests.last_redirect_cycle, predicted);
          watch_request = 0;
          continue;
        end
        tb.safety_tests.measure_entry($sformatf("request %0d cycles from a back-end redirect", offset),
                                      tb.safety_tests.request_access_cycle);
        wait_cycles(200);
        watch_request = 0;
        checks++;
        if (!request_seen) fail($sformatf("redirect trial %0d: no iTLB request after the redirect", offset));
        else if (request_vaddr != window_base(target_at_request))
          fail($sformatf("redirect trial %0d: first iTLB request after the redirect in cycle %0d is for %h in cycle %0d, expected the window %h of the target of the last redirect in cycle %0d",
                         offset, predicted, request_vaddr, request_cycle, window_base(target_at_request), redirect_cycle_at_request));
        else
          $display("progress: redirect trial %0d: redirect in cycle %0d to %h, request in cycle %0d, first iTLB request %h in cycle %0d",
                   offset, redirect_cycle_at_request, target_at_request, tb.safety_tests.request_access_cycle,
                   request_vaddr, request_cycle);
        expect_bit($sformatf("redirect trial %0d: ifu_sm_safe_state", offset), tb.ifu_sm_safe_state, 1'b1);
        wait_cycles(1000);
        done_trial = 1;
        redirect_trials++;
        trials++;
      end
      if (!done_trial) fail($sformatf("redirect trial %0d found no mispredict to place the request against", offset));
    end
  endtask

  // Bits of an instruction after its patches
  function automatic logic [31:0] patched_bits(logic [PC_WIDTH-1:0] pc, patch_t patches[$]);
    /*verilator no_inline_task*/
    logic [31:0] bits = bits_at(pc);
    foreach (patches[i]) if (patches[i].inst_pc == pc) bits[8*patches[i].offset+:8] = patches[i].value;
    if (bits[1:0] != 2'b11) bits[31:16] = '0;
    return bits;
  endfunction

  // Eviction notices for the line of a loop that runs from the micro-op cache
  task automatic evict_lookup_test();
    /*verilator no_inline_task*/
    tb.safety_tests.wait_init();
    for (int trial = 0; trial < NOTICE_TRIALS && error_count == 0 && !tb.backend.done; trial++) begin
      logic [PERF_COUNTER_WIDTH-1:0] count_before;
      longint unsigned start;
      int patched;
      patch_t patches[$];

      // Wait until the loop streams from the micro-op cache
      start = cycle;
      do begin
        count_before = tb.probe.cache_count;
        wait_cycles(100);
      end while (tb.probe.cache_count - count_before < 100 && cycle - start < 20000 && !tb.backend.done);
      if (tb.probe.cache_count - count_before < 100) begin
        fail($sformatf("notice trial %0d: the loop did not run from the micro-op cache", trial));
        return;
      end

      // Rewrite the operand fields of the line's instructions with the notice
      old_inst.delete();
      new_inst.delete();
      patched = patch_range(NOTICE_LINE, NOTICE_LINE + 64, 100, patches);
      foreach (patches[i]) begin
        logic [PC_WIDTH-1:0] pc = patches[i].inst_pc;
        uop_t before_uop;
        uop_t after_uop;
        if (old_inst.exists(pc)) continue;
        before_uop = kh_ref_pkg::expected_uop(pc);
        after_uop = kh_ref_pkg::decode(pc, patched_bits(pc, patches));
        old_inst[pc] = before_uop.inst;
        new_inst[pc] = after_uop.inst;
      end
      notice_patches = patches;
      new_seen = 0;
      old_after_notice = 0;
      notice_taken = 0;
      notice_armed = 1;
      tb.cache_tests.notice_now(pa_of(NOTICE_LINE), 0);
      wait_cycles(NEW_UOP_LIMIT);
      checks++;
      if (!notice_taken) fail($sformatf("notice trial %0d: the notice was not seen taken", trial));
      else if (!new_seen)
        fail($sformatf("notice trial %0d: no uop of the new bytes within %0d cycles of the notice in cycle %0d", trial,
                       NEW_UOP_LIMIT, notice_cycle));
      else
        $display("progress: notice trial %0d: %0d instructions rewritten, notice in cycle %0d, %0d old uops after it, first new uop in cycle %0d",
                 trial, patched, notice_cycle, old_after_notice, first_new_cycle);
      if (old_after_notice > 0) trials_with_old_after++;
      notice_taken = 0;
      notice_trials_done++;
      trials++;
    end
  endtask

  // Prediction and the micro-op cache switched off and on, then events and the pending level
  task automatic control_enables_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] control_reset;
    logic [PERF_COUNTER_WIDTH-1:0] cache_before;
    longint unsigned from;
    int unsigned redirects_before;
    control_reset = reset_value(offset_of("CONTROL"));

    // The test starts in the first cycle after reset
    init_watch = 1;
    while (cycles_out_of_reset < 1000) @(posedge clk);
    field("STATUS", "INIT_DONE", value);
    expect_value("STATUS.INIT_DONE 1000 cycles after reset", value, 0);
    while (cycles_out_of_reset < INIT_CYCLES + 5) @(posedge clk);
    field("STATUS", "INIT_DONE", value);
    expect_value("STATUS.INIT_DONE 1030 cycles after reset", value, 1);
    checks++;
    if (branches_watched == 0) fail("no conditional branch taken during the init sweep");
    $display("progress: %0d conditional branches and %0d JALRs taken during the init sweep, %0d with pred_taken",
             branches_watched, jalr_watched, branches_taken);
    branches_watched = 0;
    jalr_watched = 0;
    tb.safety_tests.wait_init();
    wait_cycles(3000);
    checks++;
    if (tb.probe.cache_count == 0) fail("the micro-op cache delivered nothing before the enables were cleared");

    $display("progress: PREDICT_ENABLE and UCACHE_ENABLE cleared");
    wr("CONTROL", control_reset & ~field_bits("CONTROL", "PREDICT_ENABLE") & ~field_bits("CONTROL", "UCACHE_ENABLE"));
    // Blocks predicted before the write may still be delivered, so watch from a back-end redirect on
    redirects_before = mispredict_count + flush_count;
    wait_cycles(200);
    while (mispredict_count + flush_count == redirects_before && error_count == 0 && !tb.backend.done) @(posedge clk);
    @(posedge clk);
    #0.1;
    cache_before = tb.probe.cache_count;
    enable_watch = 1;
    wait_cycles(ENABLE_WINDOW);
    enable_watch = 0;
    expect_value("uops from the micro-op cache with UCACHE_ENABLE clear", tb.probe.cache_count - cache_before, 0);
    checks++;
    if (branches_watched < 20) fail($sformatf("only %0d conditional branches taken while prediction was off", branches_watched));
    $display("progress: %0d conditional branches and %0d JALRs taken with prediction off, %0d with pred_taken",
             branches_watched, jalr_watched, branches_taken);

    $display("progress: enables set again");
    wr("CONTROL", control_reset);
    cache_before = tb.probe.cache_count;
    wait_cycles(ENABLE_WINDOW);
    checks++;
    if (tb.probe.cache_count == cache_before) fail("the micro-op cache delivered nothing after UCACHE_ENABLE was set again");

    $display("progress: EVENT_ENABLE without fatal, then a register request");
    tb.safety.event_enable = 4'b0111;
    wr("CONTROL", (control_reset & ~field_bits("CONTROL", "EVENT_ENABLE")) | (32'h7 << field_lsb("CONTROL", "EVENT_ENABLE")));
    from = tb.safety.cycle;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(200);
    field("ERROR_STATUS_1", "REQUEST", value);
    expect_value("ERROR_STATUS_1.REQUEST fatal bit with fatal events off", value >> 3, 1);
    expect_value("fatal events with EVENT_ENABLE's fatal bit clear", tb.safety.count_events(SOURCE_REQUEST, FATAL, from), 0);
    expect_bit("ifu_sm_fault_pending with a fatal bit and PENDING_ENABLE's fatal bit set", tb.ifu_sm_fault_pending, 1'b1);

    $display("progress: PENDING_ENABLE cleared and set");
    wr("CONTROL", (control_reset & ~field_bits("CONTROL", "EVENT_ENABLE") & ~field_bits("CONTROL", "PENDING_ENABLE"))
                  | (32'h7 << field_lsb("CONTROL", "EVENT_ENABLE")));
    wait_cycles(3);
    expect_bit("ifu_sm_fault_pending with PENDING_ENABLE clear", tb.ifu_sm_fault_pending, 1'b0);
    field("STATUS", "FAULT_PENDING", value);
    expect_value("STATUS.FAULT_PENDING with PENDING_ENABLE clear", value, 0);
    wr("CONTROL", (control_reset & ~field_bits("CONTROL", "EVENT_ENABLE") & ~field_bits("CONTROL", "PENDING_ENABLE"))
                  | (32'h7 << field_lsb("CONTROL", "EVENT_ENABLE")) | (32'h8 << field_lsb("CONTROL", "PENDING_ENABLE")));
    wait_cycles(3);
    expect_bit("ifu_sm_fault_pending with PENDING_ENABLE fatal only", tb.ifu_sm_fault_pending, 1'b1);
    field("STATUS", "FAULT_PENDING", value);
    expect_value("STATUS.FAULT_PENDING with PENDING_ENABLE fatal only", value, 1);
    wr("ERROR_STATUS_1", 32'hFFFF_FFFF);
    wr("ERROR_STATUS_0", 32'hFFFF_FFFF);
    wait_cycles(3);
    expect_bit("ifu_sm_fault_pending once every sticky bit is clear", tb.ifu_sm_fault_pending, 1'b0);
    trials++;
    wait_cycles(1000);
  endtask

  // Inside each cycle, every ready input and the eviction notice's valid are inverted for a moment;
  // valid outputs, their payloads and ifu_l1i_evict_ready must not follow. Verilator refuses the
  // blocking writes beside the models' own, so its build leaves this out and skips the test.
`ifndef VERILATOR
  always @(negedge clk) begin
    if ((active_test == "ports_independent" || flip_ready_inputs) && rst_n && cycles_out_of_reset >= 2) begin
      logic itlb_ready, l1i_ready, fault_ready, rename_ready, evict_valid;
      logic [PC_WIDTH + FETCH_ID_WIDTH:0] itlb_before, itlb_after;
      logic [PA_WIDTH + FETCH_ID_WIDTH:0] l1i_before, l1i_after;
      logic [RENAME_WIDTH-1:0] lanes_before, lanes_after;
      uop_t [RENAME_WIDTH-1:0] uops_before, uops_after;
      logic [6:0] fault_before, fault_after;
      logic evict_ready_before, evict_ready_after;
      #0.1;
      itlb_before = {tb.ifu_itlb_req_valid, tb.ifu_itlb_req_vaddr, tb.ifu_itlb_req_id};
      l1i_before = {tb.ifu_l1i_req_valid, tb.ifu_l1i_req_paddr, tb.ifu_l1i_req_id};
      lanes_before = tb.ifu_rename_valid;
      uops_before = tb.ifu_rename_uop;
      fault_before = {tb.ifu_sm_fault_valid, tb.ifu_sm_fault};
      evict_ready_before = tb.ifu_l1i_evict_ready;
      itlb_ready = tb.itlb.req_ready;
      l1i_ready = tb.l1i.req_ready;
      fault_ready = tb.safety.fault_ready;
      rename_ready = tb.backend.rename_ready;
      evict_valid = tb.l1i.evict_valid;

      // Invert, look, put back before the edge
      tb.itlb.req_ready = ~itlb_ready;
      tb.l1i.req_ready = ~l1i_ready;
      tb.safety.fault_ready = ~fault_ready;
      tb.backend.rename_ready = ~rename_ready;
      tb.l1i.evict_valid = ~evict_valid;
      #0.2;
      itlb_after = {tb.ifu_itlb_req_valid, tb.ifu_itlb_req_vaddr, tb.ifu_itlb_req_id};
      l1i_after = {tb.ifu_l1i_req_valid, tb.ifu_l1i_req_paddr, tb.ifu_l1i_req_id};
      lanes_after = tb.ifu_rename_valid;
      uops_after = tb.ifu_rename_uop;
      fault_after = {tb.ifu_sm_fault_valid, tb.ifu_sm_fault};
      evict_ready_after = tb.ifu_l1i_evict_ready;
      tb.itlb.req_ready = itlb_ready;
      tb.l1i.req_ready = l1i_ready;
      tb.safety.fault_ready = fault_ready;
      tb.backend.rename_ready = rename_ready;
      tb.l1i.evict_valid = evict_valid;
      flip_cycles++;
      if (itlb_after !== itlb_before) fail($sformatf("cycle %0d: the iTLB request follows itlb_ifu_req_ready", cycle));
      if (l1i_after !== l1i_before) fail($sformatf("cycle %0d: the L1I request follows l1i_ifu_req_ready", cycle));
      if (lanes_after !== lanes_before || (uops_after !== uops_before && lanes_before != '0))
        fail($sformatf("cycle %0d: the rename lanes follow rename_ifu_ready", cycle));
      if (fault_after[6] !== fault_before[6] || (fault_before[6] && fault_after !== fault_before))
        fail($sformatf("cycle %0d: the fault event follows sm_ifu_fault_ready", cycle));
      if (evict_ready_after !== evict_ready_before)
        fail($sformatf("cycle %0d: ifu_l1i_evict_ready follows l1i_ifu_evict_valid", cycle));
    end
  end
`endif

  // Periodic BIST switched off and on, and a slot interval below the smallest
  task automatic bist_controls_test();
    /*verilator no_inline_task*/
    logic [31:0] slice_before;
    logic [31:0] late_before;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned changes[$];
    bit running_seen;
    tb.safety_tests.wait_init();
    wait_cycles(2000);

    $display("progress: BIST_CONTROL.ENABLE cleared");
    wr("BIST_CONTROL", 0);
    wait_cycles(2 * FAST_INTERVAL);
    field("BIST_SLICE", "SLICE", slice_before);
    start = cycle;
    running_seen = 0;
    while (cycle - start < 10 * FAST_INTERVAL && error_count == 0) begin
      field("STATUS", "BIST_RUNNING", value);
      if (value != 0) running_seen = 1;
      wait_cycles(8);
    end
    expect_value("STATUS.BIST_RUNNING seen over ten slots with BIST_CONTROL.ENABLE clear", running_seen, 0);
    field("BIST_SLICE", "SLICE", value);
    expect_value("BIST_SLICE.SLICE over ten slots with BIST_CONTROL.ENABLE clear", value, slice_before);

    $display("progress: BIST_CONTROL.ENABLE set, SLICE_INTERVAL 100");
    field("BIST_SLICE", "LATE", late_before);
    wr("SLICE_INTERVAL", 100);
    wr("BIST_CONTROL", 1);
    start = cycle;
    while (changes.size() < 12 && cycle - start < 40 * FAST_INTERVAL && error_count == 0) begin
      field("BIST_SLICE", "SLICE", value);
      if (value != slice_before) begin
        changes.push_back(cycle);
        slice_before = value;
      end
      wait_cycles(4);
    end
    checks++;
    if (changes.size() < 12) fail($sformatf("only %0d slices started in 40 slots after BIST_CONTROL.ENABLE was set", changes.size()));
    else begin
      longint unsigned average = (changes[11] - changes[1]) / 10;
      slot_gaps = 10;
      $display("progress: slices 2 to 12 started %0d cycles apart on average at a SLICE_INTERVAL of 100", average);
      if (average < SMALLEST_INTERVAL - 100)
        fail($sformatf("slices started %0d cycles apart at a SLICE_INTERVAL of 100, which must act as %0d", average,
                       SMALLEST_INTERVAL));
    end
    field("BIST_SLICE", "LATE", value);
    expect_value("BIST_SLICE.LATE at a SLICE_INTERVAL of 100", value, late_before);
    field("SLICE_INTERVAL", "INTERVAL", value);
    expect_value("SLICE_INTERVAL stored as written", value, 100);
    wr("SLICE_INTERVAL", FAST_INTERVAL);
    trials++;
  endtask

  // From reset, DETECTED_LIMIT 1 and a parity upset in every bimodal row, with the pin's
  // synchronized rise placed in cycle pin_cycle after the upsets (none when negative). The run is
  // deterministic, so a first trial without the pin gives the cycle of the error-limit cause.
  task automatic limit_pin_trial(int pin_cycle, output longint unsigned limit_delay);
    logic [31:0] value;
    longint unsigned upset_cycle;
    longint unsigned from;
    kh_ram_registry_pkg::ram_handle banks[2];
    int unsigned expected_source;
    string label;
    fresh_reset();
    tb.safety_tests.wait_init();
    wait_cycles(2000);
    wr("ERROR_LIMIT", 32'h0001_0000);
    banks[0] = kh_ram_registry_pkg::lookup("tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram");
    banks[1] = kh_ram_registry_pkg::lookup("tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram");
    if (banks[0] == null || banks[1] == null) begin
      fail("bimodal banks not in the RAM registry");
      return;
    end
    limit_cause_seen = 0;
    pin_cause_seen = 0;
    cause_watch = 1;
    from = tb.safety.cycle;
    @(negedge clk);
    upset_cycle = cycle;
    foreach (banks[bank])
      for (int row = 0; row < banks[bank].depth; row++) begin
        kh_ram_registry_pkg::word_t bits = banks[bank].peek(row);
        bits[0] ^= 1'b1;
        banks[bank].poke(row, bits);
      end
    // The pin raised in cycle c is synchronized in cycle c + 2
    if (pin_cycle >= 2) begin
      repeat (pin_cycle - 2) @(posedge clk);
      #0.5;
      tb.safety.pin_driven = 1;
      tb.safety.safe_request_async = 1'b1;
    end
    wait_cycles(400);
    cause_watch = 0;
    limit_delay = limit_cause_seen ? limit_cause_cycle - upset_cycle : 0;
    checks++;
    if (!limit_cause_seen) begin
      fail("no error-limit cause within 400 cycles of the bimodal upsets");
      return;
    end
    if (pin_cycle < 2) return;
    checks++;
    if (!pin_cause_seen) begin
      fail("no pin cause within 400 cycles of the pin's rise");
      return;
    end
    label = $sformatf("error limit in cycle %0d and pin in cycle %0d", limit_cause_cycle - upset_cycle,
                      pin_cause_cycle - upset_cycle);
    expected_source = limit_cause_cycle <= pin_cause_cycle ? SOURCE_ERROR_LIMIT : SOURCE_PIN;
    rd("SAFE_STATUS", value);
    expect_value({label, ": SAFE_STATUS.SAFE_STATE"}, get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
    expect_value({label, ": SAFE_STATUS.ENTRIES"}, get(value, "SAFE_STATUS", "ENTRIES"), 1);
    expect_value({label, ": SAFE_STATUS.SOURCE"}, get(value, "SAFE_STATUS", "SOURCE"), expected_source);
    rd("ERROR_STATUS_1", value);
    expect_value({label, ": ERROR_STATUS_1.ERROR_LIMIT fatal bit"}, get(value, "ERROR_STATUS_1", "ERROR_LIMIT") >> 3, 1);
    expect_value({label, ": ERROR_STATUS_1.PIN fatal bit"}, get(value, "ERROR_STATUS_1", "PIN") >> 3, 1);
    expect_value({label, ": fatal events of the error limit"}, tb.safety.count_events(SOURCE_ERROR_LIMIT, FATAL, from), 1);
    expect_value({label, ": fatal events of the pin"}, tb.safety.count_events(SOURCE_PIN, FATAL, from), 1);
    $display("progress: %s: source %0d", label, expected_source);
    if (limit_cause_cycle == pin_cause_cycle) coincident_trials++;
    limit_trials++;
    trials++;
    tb.safety.set_pin(0);
  endtask

  task automatic limit_pin_test();
    longint unsigned limit_delay;
    longint unsigned delay;
    limit_pin_trial(-1, limit_delay);
    if (error_count != 0) return;
    $display("progress: the first error-limit cause comes %0d cycles after the bimodal upsets", limit_delay);
    for (int offset = -1; offset <= 1 && error_count == 0; offset++) limit_pin_trial(int'(limit_delay) + offset, delay);
    tb.safety.release_pin();
    wait_cycles(1000);
  endtask

  // Back-end redirects and safe-state restarts in the cycle of a decoder redirect
  task automatic decoder_redirect_test();
    int attempts = 0;
    tb.safety_tests.wait_init();
    decoder_watch = 1;
    while (backend_meets < DECODER_MEETS && attempts < 200 && error_count == 0) begin
      wait_cycles(100);
      attempts++;
    end
    $display("progress: %0d back-end redirects in the cycle of a decoder redirect", backend_meets);
    flush_permille = 0;
    flush_pair_permille = 0;

    // Register requests at random cycles after reset, while the init sweep leaves every jump to the decoder
    attempts = 0;
    while (restart_meets < DECODER_MEETS && attempts < 100 && error_count == 0) begin
      logic [31:0] value;
      fresh_reset();
      wait_cycles($urandom_range(1200, 200));
      wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
      wait_cycles(300);
      field("SAFE_STATUS", "SAFE_STATE", value);
      expect_value("SAFE_STATUS.SAFE_STATE after a request", value, 1);
      attempts++;
    end
    decoder_watch = 0;
    $display("progress: %0d safe-state restarts in the cycle of a decoder redirect, %0d requests", restart_meets, attempts);
    trials++;
  endtask

  // In the cycle of every back-end mispredict, a commit update that names the entry after X's. Left
  // out of the Verilator build for the same reason.
`ifndef VERILATOR
  always @(posedge clk) begin
    if (active_test == "meet_commit_younger" && rst_n && tb.be_ifu_redirect_valid
        && tb.be_ifu_redirect.kind == REDIRECT_MISPREDICT) begin
      logic [FTQ_INDEX_WIDTH-1:0] younger;
      younger = tb.be_ifu_redirect.ftq_index + 1'b1;
      #0.1;
      tb.backend.commit_valid = 1'b1;
      tb.backend.commit_ftq_index = younger;
      younger_commits++;
    end
  end
`endif

  // A register request while delivery waits behind a trap uop
  task automatic entry_halted_test();
    int attempts = 0;
    while (halted_trials < HALTED_TRIALS && attempts < 20 && error_count == 0) begin
      longint unsigned start;
      longint unsigned request_at;
      int unsigned flushes_before;
      bit halted = 0;
      attempts++;
      fresh_reset();
      tb.safety_tests.wait_init();
      wait_cycles($urandom_range(3000, 200));

      // Wait for a trap uop to halt delivery
      start = cycle;
      while (!halted && cycle - start < 20000 && error_count == 0) begin
        @(posedge clk);
        #0.1;
        halted = tb.backend.mode == tb.backend.MODE_TRAP;
      end
      if (!halted) continue;
      flushes_before = flush_count;
      wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
      request_at = cycle;
      wait_cycles(HALTED_ENTRY_LIMIT);
      if (flush_count != flushes_before) begin
        $display("progress: halted trial: the trap's flush came within %0d cycles of the request; retried", HALTED_ENTRY_LIMIT);
        continue;
      end
      expect_bit($sformatf("ifu_sm_safe_state %0d cycles after a request while halted behind a trap uop", HALTED_ENTRY_LIMIT),
                 tb.ifu_sm_safe_state, 1'b1);
      expect_bit("delivery still halted behind the trap uop", tb.backend.mode == tb.backend.MODE_TRAP, 1'b1);
      $display("progress: halted trial %0d: request in cycle %0d while halted, safe state from cycle %0d", halted_trials,
               request_at, tb.safety_tests.safe_rise_cycle);

      // The trap's flush restarts fetch at its target
      start = cycle;
      while (!tb.be_ifu_redirect_valid && cycle - start < 3000 && error_count == 0) begin
        @(posedge clk);
        #0.1;
      end
      checks++;
      if (!tb.be_ifu_redirect_valid) begin
        fail("no back-end redirect within 3000 cycles of a request while halted behind a trap uop");
        return;
      end
      watch_from = cycle;
      request_seen = 0;
      watch_request = 1;
      wait_cycles(200);
      watch_request = 0;
      checks++;
      if (!request_seen) fail("no iTLB request after the trap's flush");
      else if (request_vaddr != window_base(target_at_request))
        fail($sformatf("first iTLB request after the trap's flush in cycle %0d is for %h in cycle %0d, expected the window %h of the target of the last redirect in cycle %0d",
                       watch_from, request_vaddr, request_cycle, window_base(target_at_request), redirect_cycle_at_request));
      wait_cycles(1000);
      halted_trials++;
      trials++;
    end
  endtask

  // From reset, a bit stuck at a fixed cycle, and a REQUEST whose access phase is placed at
  // request_cycle after it (none when zero). The run repeats exactly, so a first trial without the
  // request gives the cycle of the hard fault's cause. With retire set, the bit is in BTB way 2 while
  // software has retired way 0 and RETIRE_LIMIT is 1, so the cause is the refused retirement.
  task automatic bist_request_trial(bit retire, int request_cycle, output longint unsigned fault_delay);
    logic [31:0] value;
    longint unsigned stick_cycle;
    longint unsigned from;
    longint unsigned start;
    int unsigned expected_source;
    string label;
    fault_delay = 0;
    release_stuck_bits();
    fresh_reset();
    tb.safety_tests.wait_init();
    if (retire) begin
      wr("WAY_LIMIT", 0);
      wr("RETIRE", 32'h1);
      wr("RETIRE_LIMIT", 32'h1);
    end
    wait_cycles(100);
    bist_cause_seen = 0;
    request_cause_seen = 0;
    bist_watch = 1;
    from = tb.safety.cycle;
    @(negedge clk);
    stick_cycle = cycle;
    if (retire) tb.dut.u_bpu.u_btb.g_bank[0].u_ram.stick_bit(BTB_STUCK_ROW, BTB_STUCK_BIT, 1'b0);
    else tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.stick_bit(STUCK_ROW, STUCK_BIT, 1'b0);
    if (request_cycle >= 1) begin
      repeat (request_cycle - 1) @(posedge clk);
      wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    end
    start = cycle;
    while (!bist_cause_seen && cycle - start < 100 * FAST_INTERVAL && error_count == 0) wait_cycles(64);
    wait_cycles(200);
    bist_watch = 0;
    checks++;
    if (!bist_cause_seen) begin
      fail($sformatf("no BIST hard-fault cause within %0d cycles of the stuck bimodal bit", 100 * FAST_INTERVAL));
      return;
    end
    fault_delay = bist_cause_cycle - stick_cycle;
    if (request_cycle < 1) return;
    checks++;
    if (!request_cause_seen) begin
      fail("no register-request cause after the REQUEST write");
      return;
    end
    label = $sformatf("%s in cycle %0d and request in cycle %0d", retire ? "refused retirement" : "BIST hard fault",
                      bist_cause_cycle - stick_cycle, request_cause_cycle - stick_cycle);
    expected_source = bist_cause_cycle > request_cause_cycle ? SOURCE_REQUEST : retire ? SOURCE_RETIRE_LIMIT : SOURCE_BIMODAL;
    rd("SAFE_STATUS", value);
    expect_value({label, ": SAFE_STATUS.SAFE_STATE"}, get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
    expect_value({label, ": SAFE_STATUS.ENTRIES"}, get(value, "SAFE_STATUS", "ENTRIES"), 1);
    expect_value({label, ": SAFE_STATUS.SOURCE"}, get(value, "SAFE_STATUS", "SOURCE"), expected_source);
    rd("ERROR_STATUS_0", value);
    if (!retire)
      expect_value({label, ": ERROR_STATUS_0.BIMODAL fatal bit"}, get(value, "ERROR_STATUS_0", "BIMODAL") >> 3, 1);
    rd("ERROR_STATUS_1", value);
    if (retire)
      expect_value({label, ": ERROR_STATUS_1.RETIRE_LIMIT fatal bit"}, get(value, "ERROR_STATUS_1", "RETIRE_LIMIT") >> 3, 1);
    expect_value({label, ": ERROR_STATUS_1.REQUEST fatal bit"}, get(value, "ERROR_STATUS_1", "REQUEST") >> 3, 1);
    expect_value({label, ": fatal events of the hard fault's source"},
                 tb.safety.count_events(retire ? SOURCE_RETIRE_LIMIT : SOURCE_BIMODAL, FATAL, from), 1);
    if (retire) begin
      field("RETIRE", "MASK", value);
      expect_value({label, ": RETIRE.MASK keeps the software's way only"}, value, 4'b0001);
    end
    expect_value({label, ": fatal events of the register request"}, tb.safety.count_events(SOURCE_REQUEST, FATAL, from), 1);
    $display("progress: %s: source %0d", label, expected_source);
    if (bist_cause_cycle == request_cause_cycle) bist_coincident_trials++;
    trials++;
  endtask

  function automatic void release_stuck_bits();
    /*verilator no_inline_task*/
    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.release_bit(STUCK_ROW, STUCK_BIT);
    tb.dut.u_bpu.u_btb.g_bank[0].u_ram.release_bit(BTB_STUCK_ROW, BTB_STUCK_BIT);
  endfunction

  task automatic bist_request_test(bit retire);
    longint unsigned fault_delay;
    longint unsigned delay;
    bist_request_trial(retire, 0, fault_delay);
    if (error_count != 0) return;
    $display("progress: the hard fault's cause comes %0d cycles after the bit was stuck", fault_delay);
    for (int offset = -1; offset <= 1 && error_count == 0; offset++)
      bist_request_trial(retire, int'(fault_delay) + offset, delay);
    release_stuck_bits();
    wait_cycles(1000);
  endtask

  // Safe state by request, then a clean pass
  task automatic enter_and_pass(string label);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(20);
    expect_bit({label, ": ifu_sm_safe_state after REQUEST"}, tb.ifu_sm_safe_state, 1'b1);
    start = cycle;
    value = 0;
    while (value == 0 && cycle - start < 4 * PASS_OPERATIONS && error_count == 0) begin
      wait_cycles(256);
      field("SAFE_STATUS", "CLEAN_PASS", value);
    end
    expect_value({label, ": SAFE_STATUS.CLEAN_PASS within four pass lengths"}, value, 1);
  endtask

  // Exit by REENABLE placed from one cycle before to one cycle after a back-end mispredict
  task automatic redirect_exit_test();
    /*verilator no_inline_task*/
    longint unsigned access;
    int exit_delay;
    int lead;
    tb.safety_tests.wait_init();
    wait_cycles(2000);

    // Cycles from the REENABLE access phase to the fall of ifu_sm_safe_state
    enter_and_pass("calibration");
    begin
      int unsigned exits = tb.safety_tests.exits_checked;
      @(posedge clk);
      #0.1;
      access = cycle + 1;
      wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
      wait_cycles(EXIT_LIMIT);
      checks++;
      if (tb.safety_tests.exits_checked != exits + 1) begin
        fail("calibration: no exit within 10 cycles of REENABLE after a clean pass");
        return;
      end
      exit_delay = int'(tb.safety_tests.safe_fall_cycle - access);
      $display("progress: REENABLE in cycle %0d, safe state low from cycle %0d", access, tb.safety_tests.safe_fall_cycle);
    end
    lead = exit_delay + 3;
    if (lead > int'(mispredict_max_delay)) begin
      fail($sformatf("an exit %0d cycles after REENABLE cannot be placed against a mispredict", exit_delay));
      return;
    end

    for (int offset = -1; offset <= 1 && error_count == 0; offset++) begin
      bit done_trial = 0;
      int attempts = 0;
      while (!done_trial && error_count == 0 && attempts < 3) begin
        longint unsigned predicted;
        bit found = 0;
        longint unsigned start;
        attempts++;
        enter_and_pass($sformatf("exit trial %0d", offset));

        // Mispredict that the back end drives lead cycles from now
        start = cycle;
        while (!found && cycle - start < 20000) begin
          @(negedge clk);
          if (tb.backend.mispredict_pending && tb.backend.mode == tb.backend.MODE_WRONG_PATH
              && tb.backend.mispredict_cycle == tb.backend.cycle + lead)
            found = 1;
        end
        if (!found) continue;
        predicted = cycle + lead;
        watch_from = predicted;
        request_seen = 0;
        watch_request = 1;
        repeat (lead + offset - exit_delay - 1) @(posedge clk);
        wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
        wait_cycles(EXIT_LIMIT);
        if (longint'(tb.safety_tests.safe_fall_cycle) != longint'(predicted) + offset
            || tb.safety_tests.last_redirect_cycle != predicted) begin
          $display("progress: exit trial %0d: exit in cycle %0d and redirect in cycle %0d, expected %0d and %0d; retried",
                   offset, tb.safety_tests.safe_fall_cycle, tb.safety_tests.last_redirect_cycle,
                   longint'(predicted) + offset, predicted);
          watch_request = 0;
          if (tb.ifu_sm_safe_state !== 1'b1) continue;
          wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
          wait_cycles(EXIT_LIMIT);
          continue;
        end
        wait_cycles(200);
        watch_request = 0;
        checks++;
        if (!request_seen) fail($sformatf("exit trial %0d: no iTLB request after the redirect", offset));
        else if (request_vaddr != window_base(target_at_request))
          fail($sformatf("exit trial %0d: first iTLB request after the redirect in cycle %0d is for %h in cycle %0d, expected the window %h of the target of the last redirect in cycle %0d",
                         offset, predicted, request_vaddr, request_cycle, window_base(target_at_request),
                         redirect_cycle_at_request));
        else
          $display("progress: exit trial %0d: redirect in cycle %0d to %h, safe state low from cycle %0d, first iTLB request %h in cycle %0d",
                   offset, redirect_cycle_at_request, target_at_request, tb.safety_tests.safe_fall_cycle, request_vaddr,
                   request_cycle);
        expect_bit($sformatf("exit trial %0d: ifu_sm_safe_state", offset), tb.ifu_sm_safe_state, 1'b0);
        done_trial = 1;
        exit_trials++;
        trials++;
        wait_cycles(1000);
      end
      if (!done_trial) fail($sformatf("exit trial %0d was not placed against a mispredict", offset));
    end
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    case (name)
      "meet_first_cycle": first_cycle_test();
      "meet_two_causes": two_causes_test();
      "meet_request_reenable": request_reenable_test();
      "meet_event_clear": event_clear_test();
      "meet_redirect_entry": redirect_entry_test();
      "meet_evict_lookup": evict_lookup_test();
      "control_enables": control_enables_test();
      "l1i_corrected", "target_fault_stop", "itlb_fault_no_l1i", "ports_independent": wait_cycles(100);
      "bist_controls": bist_controls_test();
      "meet_limit_pin": limit_pin_test();
      "meet_bist_request": bist_request_test(0);
      "meet_retire_request": bist_request_test(1);
      "meet_decoder_redirect": decoder_redirect_test();
      "meet_commit_younger": wait_cycles(100);
      "meet_entry_halted": entry_halted_test();
      "meet_redirect_exit": redirect_exit_test();
      default: ;
    endcase
    finished = 1;
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(finished, "the interface sequence ran to its end");
    require(checks > 0 || name inside {"l1i_corrected", "target_fault_stop", "itlb_fault_no_l1i", "ports_independent",
                                       "meet_commit_younger"},
            "interface outcomes were compared");
    case (name)
      "meet_first_cycle": require(trials == 3, "three first-cycle trials");
      "meet_two_causes": require(trials == 3, "three cause races");
      "meet_request_reenable": require(trials == 1, "one REQUEST and REENABLE sequence");
      "meet_event_clear": begin
        require(chosen_cycle_trials == 1, "a W1C in the cycle its event is chosen");
        require(ready_trials >= 4, "four ready placements");
      end
      "meet_redirect_entry": require(redirect_trials == 4, "four redirect placements");
      "meet_evict_lookup": begin
        require(notice_trials_done == NOTICE_TRIALS, "every notice trial ran");
        require(trials_with_old_after > 0, "old uops of a lookup before a notice delivered after it");
      end
      "l1i_corrected": begin
        require(l1i_status_seen[L1I_CORRECTED] > 0, "corrected chunk status returned");
        require(trap_count[CAUSE_HARDWARE_ERROR] == 0, "no hardware-error trap from corrected status");
      end
      "control_enables": require(trials == 1, "the enable sequence ran");
      "itlb_fault_no_l1i": begin
        require(faulting_translations > 0, "faulting translations returned");
        require(l1i_requests_seen > 0, "L1I requests seen by the observer");
      end
      "meet_redirect_exit": require(exit_trials == 3, "three exit placements");
      "ports_independent": begin
        require(flip_cycles > 1000, "inputs changed inside more than 1000 cycles");
        require(itlb_outstanding_most > 1 && l1i_outstanding_most > 1, "several requests outstanding at once");
      end
      "bist_controls": require(slot_gaps >= 10, "ten slot gaps measured");
      "meet_limit_pin": require(coincident_trials > 0, "an error-limit cause and a pin cause in one cycle");
      "meet_bist_request": require(bist_coincident_trials > 0, "a BIST hard-fault cause and a register request in one cycle");
      "meet_retire_request": require(bist_coincident_trials > 0, "a refused retirement and a register request in one cycle");
      "meet_commit_younger": require(younger_commits >= 50, "50 commit updates naming a younger entry");
      "meet_entry_halted": require(halted_trials == HALTED_TRIALS, "every request while halted behind a trap");
      "meet_decoder_redirect": begin
        require(backend_meets >= DECODER_MEETS, "back-end redirects in the cycle of a decoder redirect");
        require(restart_meets > 0, "a safe-state restart in the cycle of a decoder redirect");
      end
      "target_fault_stop": begin
        require(fault_redirects > 0, "target-fault redirects sent");
        require(requests_seen > 0, "new iTLB requests seen by the observer");
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    $display("interface: %0d values compared, %0d trials, %0d clears in the choice cycle, %0d dropped events, %0d ready placements",
             checks, trials, chosen_cycle_trials, dropped_trials, ready_trials);
    if (active_test == "meet_evict_lookup")
      $display("interface: %0d notice trials, %0d with old uops after the notice, %0d old and %0d new uops of the line after notices",
               notice_trials_done, trials_with_old_after, old_uops_total, new_uops_total);
    if (active_test == "target_fault_stop")
      $display("interface: %0d target-fault redirects, %0d iTLB requests before the next redirect, %0d new iTLB requests in all",
               fault_redirects, requests_after_fault, requests_seen);
    if (active_test == "meet_commit_younger")
      $display("interface: %0d commit updates naming the entry after a mispredict's", younger_commits);
    if (active_test == "meet_decoder_redirect")
      $display("interface: %0d decoder redirects, %0d met by a back-end redirect, %0d by a safe-state restart",
               decoder_redirects, backend_meets, restart_meets);
    if (active_test == "meet_limit_pin")
      $display("interface: %0d error-limit trials, %0d with the pin's cause in the same cycle", limit_trials,
               coincident_trials);
    if (active_test == "ports_independent")
      $display("interface: inputs changed inside %0d cycles, at most %0d iTLB and %0d L1I requests outstanding",
               flip_cycles, itlb_outstanding_most, l1i_outstanding_most);
    if (active_test == "itlb_fault_no_l1i")
      $display("interface: %0d faulting translations, %0d L1I requests", faulting_translations, l1i_requests_seen);
    if (active_test == "l1i_corrected")
      $display("interface: %0d chunks returned corrected", l1i_status_seen[L1I_CORRECTED]);
  endfunction

endmodule
