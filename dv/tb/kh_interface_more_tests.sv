// Interface rule tests, second set

module kh_interface_more_tests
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

  localparam int unsigned PASS_OPERATIONS = 57_280;
  localparam int unsigned EXIT_LIMIT = 10;
  localparam int unsigned EXIT_ATTEMPTS = 4;
  localparam int unsigned LOOP_PASSES = 120_000;
  localparam logic [PC_WIDTH-1:0] LOOP_START = 40'h00_8000_3000;
  localparam int unsigned DECODER_SAMPLE = 300;
  localparam int unsigned FORCED_MEETS = 3;
  localparam int unsigned FORCED_CYCLE_LIMIT = 400_000;
  localparam int unsigned RESPONSE_MEETS = 20;
  localparam int unsigned FAST_INTERVAL = 1024;

  string active_test;
  bit busy;
  bit finished;
  int unsigned checks;
  int unsigned trials;

  // Cycle count, as the safety tests count it
  longint unsigned cycle;

  // First uop after every back-end redirect
  bit first_uop_pending;
  logic [PC_WIDTH-1:0] first_uop_target;
  longint unsigned first_uop_redirect_cycle;
  int unsigned first_uops_checked;

  // First iTLB request that starts after a watched cycle
  bit itlb_held;
  bit itlb_new;
  bit watch_request;
  bit request_seen;
  longint unsigned watch_from;
  logic [PC_WIDTH-1:0] request_vaddr;
  longint unsigned request_cycle;
  logic [PC_WIDTH-1:0] redirect_target;
  longint unsigned redirect_cycle;
  logic [PC_WIDTH-1:0] target_at_request;

  // Safe-state exit against a decoder redirect
  bit decoder_record;
  longint unsigned decoder_cycles[$];
  bit restart_watch;
  bit restart_seen;
  longint unsigned restart_cycle;
  bit restart_met;
  int unsigned exit_meets;
  int unsigned exit_attempts;

  // Forced BIST operations against a back-end redirect
  int unsigned forced_cycles;
  int unsigned forced_meets;
  int unsigned forced_tries;
  longint unsigned forced_meet_cycle;
  logic [PC_WIDTH-1:0] forced_meet_target;
  bit forced_meet_new;

  // Responses against a back-end redirect
  bit id_dropped[1 << FETCH_ID_WIDTH];
  bit l1i_held;
  int unsigned itlb_meets;
  int unsigned l1i_meets;
  int unsigned l1i_requests_seen;

  // L1I requests behind a target fault
  bit fault_stop;
  logic [PC_WIDTH-1:0] fault_target;
  longint unsigned fault_cycle;
  int unsigned fault_redirects;
  int unsigned l1i_after_fault;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"meet_exit_decoder", "meet_forced_redirect", "meet_redirect_response", "target_fault_no_l1i"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    case (name)
      "meet_exit_decoder": begin
        busy = 1;
        l1i_max_latency = 1;
        l1i_ready_percent = 100;
        itlb_max_latency = 1;
        itlb_ready_percent = 100;
      end
      "meet_forced_redirect": begin
        busy = 1;
        tb.trace_length = 200000;
      end
      "meet_redirect_response": begin
        tb.trace_length = 8000;
        itlb_max_latency = 12;
        l1i_max_latency = 12;
        mispredict_max_delay = 8;
        flush_permille = 10;
        flush_pair_permille = 2;
      end
      "target_fault_no_l1i": begin
        tb.trace_length = 8000;
        target_fault_permille = 40;
      end
      default: ;
    endcase
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    case (name)
      "meet_exit_decoder": jump_loop_program();
      "meet_forced_redirect": tb.random_program(tb.make_mix(30, 12, 0, 70), 0);
      default: tb.random_program(tb.make_mix(30, 20, 0, 60), 0);
    endcase
    return 1;
  endfunction

  // Three plain instructions closed by a jump back, so that every safe-state pass of the loop ends
  // in a decoder redirect
  function automatic void jump_loop_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc = LOOP_START;
    region_low = LOOP_START;
    for (int i = 0; i < 3; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(int'(LOOP_START - pc), 0), SLOT_PLAIN);
    region_high = LOOP_START + 64;
    trace.delete();
    for (int pass = 0; pass < LOOP_PASSES; pass++)
      for (logic [PC_WIDTH-1:0] step = LOOP_START; step <= pc; step += 4) trace.push_back(step);
  endfunction

  // Port observation
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // First uop that rename takes after a back-end redirect must be at its target
      if (first_uop_pending && tb.rename_ifu_ready && !tb.be_ifu_redirect_valid && tb.ifu_rename_valid[0]) begin
        first_uop_pending = 0;
        first_uops_checked++;
        if (tb.ifu_rename_uop[0].pc != first_uop_target)
          fail($sformatf("cycle %0d: first uop after the redirect in cycle %0d is at %h, expected the target %h",
                         cycle - 1, first_uop_redirect_cycle, tb.ifu_rename_uop[0].pc, first_uop_target));
      end

      // First iTLB request that starts after the watched cycle
      itlb_new = tb.ifu_itlb_req_valid && !itlb_held;
      if (watch_request && !request_seen && itlb_new && cycle - 1 > watch_from) begin
        request_seen = 1;
        request_vaddr = tb.ifu_itlb_req_vaddr;
        request_cycle = cycle - 1;
        target_at_request = redirect_target;
      end
      itlb_held = tb.ifu_itlb_req_valid && !tb.itlb_ifu_req_ready;

      // Decoder redirects at the FTQ's input and the safe-state restart
      if (decoder_record && tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1) decoder_cycles.push_back(cycle - 1);
      if (restart_watch && !restart_seen && tb.dut.u_ftq.safety_ftq_restart_valid === 1'b1) begin
        restart_seen = 1;
        restart_cycle = cycle - 1;
        restart_met = tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1;
        watch_from = cycle - 1;
      end

      // Forced BIST operations, and those met by a back-end redirect
      if (active_test == "meet_forced_redirect" && tb.dut.u_safety.u_bist.bist_safety_hold_p0 === 1'b1) begin
        forced_cycles++;
        if (tb.be_ifu_redirect_valid) begin
          forced_meets++;
          forced_meet_cycle = cycle - 1;
          forced_meet_target = tb.be_ifu_redirect.target;
          forced_meet_new = 1;
        end
      end

      // No L1I request with the ID of an iTLB response that came with a redirect, until the ID is used again
      if (tb.ifu_l1i_req_valid && !l1i_held) begin
        l1i_requests_seen++;
        if (id_dropped[tb.ifu_l1i_req_id])
          fail($sformatf("cycle %0d: L1I request for %h with ID %0d, whose iTLB response came with a redirect", cycle - 1,
                         tb.ifu_l1i_req_paddr, tb.ifu_l1i_req_id));
      end
      if (tb.be_ifu_redirect_valid && tb.itlb_ifu_resp_valid) begin
        itlb_meets++;
        id_dropped[tb.itlb_ifu_resp_id] = 1;
      end
      if (tb.be_ifu_redirect_valid && tb.l1i_ifu_resp_valid) l1i_meets++;
      if (tb.ifu_itlb_req_valid && tb.itlb_ifu_req_ready) id_dropped[tb.ifu_itlb_req_id] = 0;

      // No new L1I request from a target-fault redirect to the next redirect
      if (active_test == "target_fault_no_l1i") begin
        if (fault_stop && tb.ifu_l1i_req_valid && !l1i_held && !tb.be_ifu_redirect_valid) begin
          l1i_after_fault++;
          fail($sformatf("cycle %0d: L1I request for %h after the target-fault redirect to %h in cycle %0d", cycle - 1,
                         tb.ifu_l1i_req_paddr, fault_target, fault_cycle));
        end
        if (tb.be_ifu_redirect_valid) begin
          fault_stop = tb.be_ifu_redirect.target_fault != TARGET_FAULT_NONE;
          if (fault_stop) begin
            fault_redirects++;
            fault_cycle = cycle - 1;
            fault_target = tb.be_ifu_redirect.target;
          end
        end
      end
      l1i_held = tb.ifu_l1i_req_valid && !tb.l1i_ifu_req_ready;

      // Back-end redirects
      if (tb.be_ifu_redirect_valid) begin
        redirect_target = tb.be_ifu_redirect.target;
        redirect_cycle = cycle - 1;
        first_uop_pending = 1;
        first_uop_target = tb.be_ifu_redirect.target;
        first_uop_redirect_cycle = cycle - 1;
      end
    end else begin
      itlb_held = 0;
      l1i_held = 0;
      first_uop_pending = 0;
      fault_stop = 0;
      id_dropped = '{default: 0};
    end
  end

  function automatic void expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    /*verilator no_inline_task*/
    checks++;
    if (seen !== expected) fail($sformatf("%s: read %0h, expected %0h", what, seen, expected));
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

  // Safe state by request, then a clean pass
  task automatic enter_and_pass(string label);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(20);
    checks++;
    if (tb.ifu_sm_safe_state !== 1'b1) fail($sformatf("%s: ifu_sm_safe_state low 20 cycles after REQUEST", label));
    start = cycle;
    value = 0;
    while (value == 0 && cycle - start < 4 * PASS_OPERATIONS && error_count == 0) begin
      wait_cycles(256);
      field("SAFE_STATUS", "CLEAN_PASS", value);
    end
    expect_value({label, ": SAFE_STATUS.CLEAN_PASS within four pass lengths"}, value, 1);
  endtask

  // Exit by REENABLE placed so that the exit's restart falls on a decoder redirect of the jump loop.
  // The first attempt measures the cycles from the access phase to the restart.
  task automatic exit_decoder_test();
    /*verilator no_inline_task*/
    int exit_delay = -1;
    tb.safety_tests.wait_init();
    wait_cycles(2000);
    for (int attempt = 0; attempt < EXIT_ATTEMPTS && exit_meets == 0 && error_count == 0; attempt++) begin
      string label = $sformatf("exit attempt %0d", attempt);
      longint unsigned period;
      longint unsigned planned;
      longint unsigned access;
      int unsigned exits;
      logic [31:0] value;
      exit_attempts++;
      enter_and_pass(label);
      if (error_count != 0) return;

      // Decoder redirects of the loop in safe state
      decoder_cycles.delete();
      decoder_record = 1;
      wait_cycles(DECODER_SAMPLE);
      decoder_record = 0;
      checks++;
      if (decoder_cycles.size() < 4) begin
        fail($sformatf("%s: %0d decoder redirects in %0d safe-state cycles of the jump loop", label, decoder_cycles.size(),
                       DECODER_SAMPLE));
        return;
      end
      period = decoder_cycles[$] - decoder_cycles[$-1];
      if (decoder_cycles[$-1] - decoder_cycles[$-2] != period || decoder_cycles[$-2] - decoder_cycles[$-3] != period)
        $display("progress: %s: decoder redirects in cycles %0d, %0d, %0d and %0d are not evenly spaced", label,
                 decoder_cycles[$-3], decoder_cycles[$-2], decoder_cycles[$-1], decoder_cycles[$]);
      else $display("progress: %s: a decoder redirect every %0d cycles in safe state", label, period);

      // Access phase placed so that the restart falls on a predicted decoder redirect
      // Read the cycle count only after the observer has updated it at the edge
      planned = decoder_cycles[$];
      @(posedge clk);
      #0.1;
      if (exit_delay >= 0) begin
        while (planned < cycle + longint'(exit_delay) + 4) planned += period;
        while (cycle + 1 + longint'(exit_delay) < planned) begin
          @(posedge clk);
          #0.1;
        end
      end
      access = cycle + 1;
      exits = tb.safety_tests.exits_checked;
      restart_seen = 0;
      restart_met = 0;
      restart_watch = 1;
      request_seen = 0;
      watch_from = '1;
      watch_request = 1;
      wr_now("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
      wait_cycles(EXIT_LIMIT + 10);
      restart_watch = 0;
      checks++;
      if (tb.safety_tests.exits_checked != exits + 1 || !restart_seen) begin
        fail($sformatf("%s: no exit and restart within %0d cycles of REENABLE after a clean pass", label, EXIT_LIMIT + 10));
        return;
      end
      exit_delay = int'(restart_cycle - access);
      $display("progress: %s: REENABLE in cycle %0d, restart in cycle %0d (%s), planned decoder redirect in cycle %0d",
               label, access, restart_cycle, restart_met ? "with a decoder redirect" : "alone",
               exit_delay >= 0 && attempt > 0 ? planned : 0);
      wait_cycles(200);
      watch_request = 0;

      // Outcome of the exit, met or not: out of safe state, fetch from the restart on at the loop
      checks++;
      if (!request_seen) fail($sformatf("%s: no iTLB request after the exit's restart", label));
      else if (request_vaddr != window_base(LOOP_START))
        fail($sformatf("%s: first iTLB request after the restart in cycle %0d is for %h in cycle %0d, expected the loop's window %h",
                       label, restart_cycle, request_vaddr, request_cycle, window_base(LOOP_START)));
      checks++;
      if (tb.ifu_sm_safe_state !== 1'b0) fail($sformatf("%s: ifu_sm_safe_state high after the exit", label));
      field("SAFE_STATUS", "SAFE_STATE", value);
      expect_value({label, ": SAFE_STATUS.SAFE_STATE after the exit"}, value, 0);
      if (restart_met) begin
        $display("progress: %s: restart met a decoder redirect in cycle %0d, first iTLB request %h in cycle %0d",
                 label, restart_cycle, request_vaddr, request_cycle);
        exit_meets++;
      end
      trials++;
      wait_cycles(1000);
    end
  endtask

  // Back-end flushes asked for while a forced BIST operation holds prediction; a forced run stays
  // forced to its end, so the flush one cycle later usually meets another forced operation
  task automatic forced_redirect_test();
    /*verilator no_inline_task*/
    logic [31:0] slice_before;
    logic [31:0] late_before;
    logic [31:0] value;
    longint unsigned start;
    longint unsigned last_try = 0;
    tb.safety_tests.wait_init();
    wait_cycles(2000);
    field("BIST_SLICE", "SLICE", slice_before);
    field("BIST_SLICE", "LATE", late_before);
    start = cycle;
    while (forced_meets < FORCED_MEETS && cycle - start < FORCED_CYCLE_LIMIT && error_count == 0 && !tb.backend.done) begin
      @(negedge clk);
      if (forced_meet_new) begin
        forced_meet_new = 0;
        watch_from = forced_meet_cycle;
        request_seen = 0;
        watch_request = 1;
        wait_cycles(200);
        watch_request = 0;
        checks++;
        if (!request_seen) fail($sformatf("no iTLB request after the redirect in cycle %0d", forced_meet_cycle));
        else if (target_at_request != forced_meet_target)
          $display("progress: a later redirect to %h came before the first iTLB request after the meet in cycle %0d",
                   target_at_request, forced_meet_cycle);
        else if (request_vaddr != window_base(forced_meet_target))
          fail($sformatf("first iTLB request after the redirect to %h in cycle %0d, met by a forced BIST operation, is for %h in cycle %0d",
                         forced_meet_target, forced_meet_cycle, request_vaddr, request_cycle));
        else
          $display("progress: redirect to %h in cycle %0d met a forced BIST operation, first iTLB request %h in cycle %0d",
                   forced_meet_target, forced_meet_cycle, request_vaddr, request_cycle);
        continue;
      end
      if (tb.dut.u_safety.u_bist.bist_safety_hold_p0 === 1'b1 && !directed_flush_pending && cycle > last_try + 20
          && tb.backend.mode inside {tb.backend.MODE_NORMAL, tb.backend.MODE_WRONG_PATH, tb.backend.MODE_TRAP}) begin
        directed_flush_cache = 1'b1;
        directed_flush_pending = 1;
        last_try = cycle;
        forced_tries++;
      end
    end
    $display("progress: %0d forced BIST operation cycles, %0d flushes asked for in one, %0d met", forced_cycles,
             forced_tries, forced_meets);

    // BIST went on undisturbed
    wait_cycles(3 * FAST_INTERVAL);
    field("BIST_SLICE", "SLICE", value);
    checks++;
    if (value == slice_before) fail("BIST_SLICE.SLICE did not move while forced operations met redirects");
    field("BIST_SLICE", "LATE", value);
    expect_value("BIST_SLICE.LATE after the redirects", value, late_before);
    field("BIST_STATUS", "TRANSIENTS", value);
    expect_value("BIST_STATUS.TRANSIENTS after the redirects", value, 0);
    field("BIST_FAULT", "VALID", value);
    expect_value("BIST_FAULT.VALID after the redirects", value, 0);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after the redirects", value, 0);
    trials++;
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    case (name)
      "meet_exit_decoder": exit_decoder_test();
      "meet_forced_redirect": forced_redirect_test();
      default: wait_cycles(100);
    endcase
    // The checks are done, so the rest of a long trace need not run
    if (name inside {"meet_exit_decoder", "meet_forced_redirect"}) tb.backend.done = 1;
    finished = 1;
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(finished, "the interface sequence ran to its end");
    if (name != "meet_exit_decoder") require(first_uops_checked > 0, "first uops after redirects compared");
    case (name)
      "meet_exit_decoder": require(exit_meets > 0, "a safe-state exit's restart in the cycle of a decoder redirect");
      "meet_forced_redirect": require(forced_meets >= FORCED_MEETS, "back-end redirects in the cycle of a forced BIST operation");
      "meet_redirect_response": begin
        require(itlb_meets >= RESPONSE_MEETS, "iTLB responses in the cycle of a back-end redirect");
        require(l1i_meets >= RESPONSE_MEETS, "L1I responses in the cycle of a back-end redirect");
        require(l1i_requests_seen > 0, "L1I requests seen by the observer");
      end
      "target_fault_no_l1i": begin
        require(fault_redirects > 0, "target-fault redirects sent");
        require(l1i_requests_seen > 0, "L1I requests seen by the observer");
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    $display("interface: %0d values compared, %0d trials, %0d first uops after redirects at their targets", checks, trials,
             first_uops_checked);
    if (active_test == "meet_exit_decoder")
      $display("interface: %0d exits, %0d with the restart in the cycle of a decoder redirect", exit_attempts, exit_meets);
    if (active_test == "meet_forced_redirect")
      $display("interface: %0d forced BIST operation cycles, %0d met by a back-end redirect", forced_cycles, forced_meets);
    if (active_test == "meet_redirect_response")
      $display("interface: %0d iTLB and %0d L1I responses in the cycle of a redirect, %0d L1I requests", itlb_meets,
               l1i_meets, l1i_requests_seen);
    if (active_test == "target_fault_no_l1i")
      $display("interface: %0d target-fault redirects, %0d L1I requests before the next redirect, %0d L1I requests in all",
               fault_redirects, l1i_after_fault, l1i_requests_seen);
  endfunction

endmodule
