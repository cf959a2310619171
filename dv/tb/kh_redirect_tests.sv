// Redirect timing tests

module kh_redirect_tests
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

  // Offsets of the back-end redirect from the event it meets, T-1 to T+2
  localparam int FIRST_OFFSET = -1;
  localparam int OFFSETS = 4;

  // Placement against events of a run repeated from reset
  localparam int unsigned MEASURE_FROM = 150;
  localparam int unsigned MEASURE_TO = 950;
  localparam int unsigned EVENT_SPACING = 60;
  localparam int unsigned PLACED_EVENTS = 3;
  localparam int unsigned QUIET_AROUND = 4;
  localparam int unsigned WATCH_CYCLES = 300;
  localparam int unsigned REQUEST_CYCLES[6] = '{300, 410, 520, 640, 760, 880};
  localparam int unsigned REQUEST_SETS = 3;
  localparam int unsigned PATCH_PERCENT = 50;
  localparam logic [PC_WIDTH-1:0] LOOP_BASE = 40'h00_8000_0000;

  // Counts that the tests with random traffic must reach
  localparam int unsigned RESPONSE_MEETS = 20;
  localparam int unsigned CHAIN_RUNS = 20;
  localparam int unsigned MISPREDICT_CHAIN_RUNS = 10;
  localparam int unsigned RENAME_MEETS = 5;
  localparam int unsigned COMMIT_MEETS = 20;
  localparam int unsigned TRY_SPACING = 30;

  string active_test;
  bit busy;
  bit finished;
  int unsigned checks;

  // Index of the running cycle; the first cycle after reset is cycle 0
  longint unsigned cycle;

  // Back-end redirects and events of the running trial, by cycle
  logic [PC_WIDTH-1:0] redirect_log[longint unsigned];
  bit event_log[longint unsigned];
  longint unsigned event_cycles[$];
  bit record_events;

  // First iTLB request that starts after a cycle
  bit itlb_held;
  bit request_watch;
  bit request_seen;
  longint unsigned request_from;
  logic [PC_WIDTH-1:0] request_vaddr;
  longint unsigned request_cycle;
  logic [PC_WIDTH-1:0] last_target;
  logic [PC_WIDTH-1:0] target_at_request;

  // Placement results by offset
  int unsigned placed[OFFSETS];
  int unsigned unplaced[OFFSETS];
  int unsigned event_kept[OFFSETS];

  // Responses against redirects, by port (0 iTLB, 1 L1I) and offset, from the last four cycles
  int unsigned response_meets[2][OFFSETS];
  bit redirect_history[OFFSETS];
  bit response_history[2][OFFSETS];

  // Runs of back-end redirects in consecutive cycles, by length (3 for three or more)
  int unsigned run_length;
  bit run_led_by_mispredict;
  int unsigned chain_runs[4];
  int unsigned mispredict_chain_runs[4];
  int unsigned chained_flushes;

  // Rename ready changes around a planned flush, by offset and direction (0 falls, 1 rises)
  longint unsigned rename_flush_cycle;
  int rename_case;
  int unsigned rename_meets[OFFSETS][2];
  int unsigned rename_unplaced;

  // Commit updates around a mispredict, by offset
  longint unsigned commit_redirect_cycle;
  int commit_offset;
  logic [FTQ_INDEX_WIDTH-1:0] commit_index;
  bit commit_last_valid;
  int unsigned commit_meets[OFFSETS];
  int unsigned commit_unplaced;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"redirect_decoder_meet", "redirect_entry_meet", "redirect_fill_meet", "redirect_response_meet",
                        "redirect_chains", "redirect_rename_meet", "redirect_commit_meet"};
  endfunction

  function automatic bit placed_test(string name);
    /*verilator no_inline_task*/
    return name inside {"redirect_decoder_meet", "redirect_entry_meet", "redirect_fill_meet"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    tb.trace_length = 8000;
    if (placed_test(name)) begin
      // Fixed latencies and no random stall, so that every run from reset repeats exactly
      busy = 1;
      tb.trace_length = 20000;
      l1i_max_latency = 2;
      l1i_min_latency = 2;
      l1i_ready_percent = 100;
      itlb_max_latency = 1;
      itlb_ready_percent = 100;
      mispredict_max_delay = 1;
      commit_latency = 4;
    end
    case (name)
      "redirect_response_meet": begin
        itlb_max_latency = 12;
        l1i_max_latency = 12;
        mispredict_max_delay = 8;
        flush_permille = 10;
        flush_pair_permille = 2;
        rename_stall_percent = 20;
        rename_burst_percent = 20;
      end
      "redirect_chains": begin
        flush_pair_permille = 15;
        flush_triple_permille = 15;
        mispredict_max_delay = 6;
        rename_stall_percent = 20;
        rename_burst_percent = 20;
      end
      "redirect_rename_meet": begin
        tb.trace_length = 12000;
        rename_stall_percent = 10;
      end
      "redirect_commit_meet": begin
        tb.trace_length = 12000;
        commit_latency = 2;
        mispredict_max_delay = 3;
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
      "redirect_fill_meet": dense_loops();
      "redirect_decoder_meet": tb.random_program(tb.make_mix(30, 20, 0, 60), 0);
      default: tb.random_program(tb.make_mix(30, 20, 0, 60), 0);
    endcase
    return 1;
  endfunction

  // Dense loops one after another, so that the decode path fills a line at a time
  function automatic void dense_loops();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = LOOP_BASE;
    logic [PC_WIDTH-1:0] starts[$];
    logic [PC_WIDTH-1:0] exits[$];
    region_low = window;
    for (int i = 0; i < 8; i++) begin
      logic [PC_WIDTH-1:0] start;
      int uops[$];
      int windows = pick(1, 2);
      for (int w = 0; w < windows; w++) uops.push_back(pick(8, 16));
      exits.push_back(build_dense_loop(window, uops, start));
      starts.push_back(start);
      window = window_base(exits[$]) + 64;
    end
    region_high = window;
    foreach (exits[i]) patch_jump(exits[i], starts[(i + 1) % starts.size()]);
    trace.delete();
    while (trace.size() < tb.trace_length) foreach (starts[i]) void'(append_loop(starts[i], pick(4, 12), '0));
  endfunction

  function automatic bit event_now();
    /*verilator no_inline_task*/
    case (active_test)
      "redirect_decoder_meet": return tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1;
      "redirect_entry_meet": return tb.dut.u_ftq.safety_ftq_restart_valid === 1'b1;
      "redirect_fill_meet": return tb.dut.u_uop_cache.fill_write === 1'b1;
      default: return 0;
    endcase
  endfunction

  // Port observation
  always @(posedge clk) begin
    if (rst_n) begin
      bit redirect_now;
      redirect_now = tb.be_ifu_redirect_valid === 1'b1;

      // Events and redirects of the trial
      if (record_events && event_now()) begin
        event_log[cycle] = 1;
        event_cycles.push_back(cycle);
      end
      if (redirect_now) begin
        redirect_log[cycle] = tb.be_ifu_redirect.target;
        last_target = tb.be_ifu_redirect.target;
      end

      // First iTLB request that starts after the watched cycle
      if (request_watch && !request_seen && tb.ifu_itlb_req_valid && !itlb_held && cycle > request_from) begin
        request_seen = 1;
        request_vaddr = tb.ifu_itlb_req_vaddr;
        request_cycle = cycle;
        target_at_request = last_target;
      end
      itlb_held = tb.ifu_itlb_req_valid && !tb.itlb_ifu_req_ready;

      // Responses two cycles ago against redirects from three cycles ago to now
      for (int k = OFFSETS - 1; k > 0; k--) begin
        redirect_history[k] = redirect_history[k-1];
        response_history[0][k] = response_history[0][k-1];
        response_history[1][k] = response_history[1][k-1];
      end
      redirect_history[0] = redirect_now;
      response_history[0][0] = tb.itlb_ifu_resp_valid === 1'b1;
      response_history[1][0] = tb.l1i_ifu_resp_valid === 1'b1;
      for (int port = 0; port < 2; port++)
        if (response_history[port][2])
          for (int offset = 0; offset < OFFSETS; offset++)
            if (redirect_history[2 - (offset + FIRST_OFFSET)]) response_meets[port][offset]++;

      // Runs of redirects in consecutive cycles
      if (redirect_now) begin
        if (run_length == 0) run_led_by_mispredict = tb.be_ifu_redirect.kind == REDIRECT_MISPREDICT;
        run_length++;
      end else if (run_length > 0) begin
        chain_runs[run_length > 3 ? 3 : run_length]++;
        if (run_led_by_mispredict) mispredict_chain_runs[run_length > 3 ? 3 : run_length]++;
        run_length = 0;
      end

      // Planned rename ready change: the flush must come in its cycle with lanes valid
      if (rename_case >= 0 && cycle == rename_flush_cycle) begin
        if (redirect_now && tb.ifu_rename_valid !== '0) rename_meets[rename_case / 2][rename_case % 2]++;
        else rename_unplaced++;
        rename_case = -1;
      end

      // Planned commit update: the mispredict in its cycle, the update at its offset
      if (commit_offset >= 0 && cycle == commit_redirect_cycle
          && !(redirect_now && tb.be_ifu_redirect.kind == REDIRECT_MISPREDICT)) begin
        commit_unplaced++;
        commit_offset = -1;
      end
      if (commit_offset >= 0 && cycle == commit_redirect_cycle + longint'(commit_offset)) begin
        if (tb.be_ifu_commit_valid === 1'b1 && tb.be_ifu_commit_ftq_index == commit_index)
          commit_meets[commit_offset - FIRST_OFFSET]++;
        else commit_unplaced++;
        commit_offset = -1;
      end

      // Commit update of the back end's own in the cycle before a mispredict
      if (active_test == "redirect_commit_meet" && redirect_now && tb.be_ifu_redirect.kind == REDIRECT_MISPREDICT
          && commit_last_valid)
        commit_meets[0]++;
      commit_last_valid = tb.be_ifu_commit_valid === 1'b1;

      cycle++;
    end else begin
      cycle = 0;
      itlb_held = 0;
      run_length = 0;
      commit_last_valid = 0;
      redirect_history = '{default: 0};
      response_history = '{default: 0};
    end
  end

  initial begin
    rename_case = -1;
    commit_offset = -1;
  end

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  // Wait for the negative edge inside a cycle; the caller stands at a negative edge
  task automatic wait_until(longint unsigned target_cycle);
    /*verilator no_inline_task*/
    while (cycle < target_cycle) @(negedge clk);
  endtask

  // This task and its callers stay inlined, because Verilator refuses the blocking writes of the
  // models' first-cycle presets beside their own non-blocking ones (BLKANDNBLK)
  task automatic fresh_reset();
    // Assert reset away from a clock edge, as the outputs must fall with it
    #0.7;
    tb.apply_reset(3);
    redirect_log.delete();
    event_log.delete();
    event_cycles.delete();
  endtask

  // A run from reset with the register request of its set, whose access phase is in the set's
  // cycle, and a flush with cache_flush in the given cycle (none for cycle 0)
  task automatic run_to(int set, longint unsigned flush_cycle);
    bit request = active_test == "redirect_entry_meet";
    fresh_reset();
    record_events = 1;
    request_from = flush_cycle;
    request_seen = 0;
    request_watch = flush_cycle != 0;
    if (request && (flush_cycle == 0 || flush_cycle >= REQUEST_CYCLES[set])) begin
      request_now(set);
      request = 0;
    end
    if (flush_cycle == 0) return;
    wait_until(flush_cycle - 1);
    if (active_test == "redirect_fill_meet") void'(patch_range(region_low, region_high, PATCH_PERCENT, flush_patches));
    directed_flush_cache = 1'b1;
    directed_flush_pending = 1;
    if (request) request_now(set);
  endtask

  task automatic request_now(int set);
    /*verilator no_inline_task*/
    wait_until(REQUEST_CYCLES[set] - 1);
    fork
      tb.apb.write_strobe(offset_of("SAFE_CONTROL"), field_bits("SAFE_CONTROL", "REQUEST"), 4'b1111, 1);
    join_none
  endtask

  // Events of a run from reset without a flush, at least the spacing apart and clear of redirects
  task automatic measure(int set, ref longint unsigned chosen[$]);
    int wanted = active_test == "redirect_entry_meet" ? 1 : PLACED_EVENTS;
    run_to(set, 0);
    wait_until(MEASURE_TO + QUIET_AROUND);
    record_events = 0;
    chosen.delete();
    foreach (event_cycles[i]) begin
      longint unsigned event_cycle = event_cycles[i];
      bit quiet = 1;
      if (event_cycle < MEASURE_FROM || event_cycle > MEASURE_TO || chosen.size() >= wanted) continue;
      if (chosen.size() > 0 && event_cycle < chosen[$] + EVENT_SPACING) continue;
      for (longint unsigned c = event_cycle - QUIET_AROUND; c <= event_cycle + QUIET_AROUND; c++)
        if (redirect_log.exists(c)) quiet = 0;
      if (quiet) chosen.push_back(event_cycle);
    end
    $display("progress: measuring run %0d: %0d events between cycles %0d and %0d, placed against %p", set,
             event_cycles.size(), MEASURE_FROM, MEASURE_TO, chosen);
  endtask

  // One back-end flush with cache_flush at an offset from an event of the measuring run
  task automatic place(int set, longint unsigned event_cycle, int offset);
    longint unsigned flush_cycle = longint'(event_cycle) + longint'(offset);
    int first_kept = active_test == "redirect_fill_meet" ? 1 : 0;
    string label = $sformatf("event in cycle %0d, flush at T+%0d", event_cycle, offset);
    if (offset < 0) label = $sformatf("event in cycle %0d, flush at T%0d", event_cycle, offset);
    run_to(set, flush_cycle);
    wait_cycles(WATCH_CYCLES);
    request_watch = 0;
    record_events = 0;

    // No line written in the cycle of the flush
    if (active_test == "redirect_fill_meet") begin
      checks++;
      if (event_log.exists(flush_cycle))
        fail($sformatf("%s: the micro-op cache wrote a line in the cycle of the redirect with cache_flush", label));
    end

    // Placement as planned, with the event unmoved where the flush came after it; a fill in the
    // flush's own cycle is dropped
    if (!redirect_log.exists(flush_cycle) || (offset >= first_kept && !event_log.exists(event_cycle))) begin
      $display("progress: %s: not placed (redirect %0d, event %0d)", label, redirect_log.exists(flush_cycle),
               event_log.exists(event_cycle));
      unplaced[offset - FIRST_OFFSET]++;
      directed_flush_pending = 0;
      flush_patches.delete();
      return;
    end
    placed[offset - FIRST_OFFSET]++;
    if (event_log.exists(event_cycle)) event_kept[offset - FIRST_OFFSET]++;

    // Fetch restarts at the flush target through the decode path
    checks++;
    if (!request_seen) fail($sformatf("%s: no iTLB request after the flush", label));
    else if (target_at_request != redirect_log[flush_cycle])
      $display("progress: %s: a later redirect to %h came before the first iTLB request", label, target_at_request);
    else if (request_vaddr != window_base(redirect_log[flush_cycle]))
      fail($sformatf("%s: first iTLB request after the flush to %h is for %h in cycle %0d", label,
                     redirect_log[flush_cycle], request_vaddr, request_cycle));
    else
      $display("progress: %s: flush to %h, event %s, first iTLB request %h in cycle %0d", label,
               redirect_log[flush_cycle], event_log.exists(event_cycle) ? "kept" : "gone", request_vaddr,
               request_cycle);

    if (active_test == "redirect_entry_meet") begin
      checks++;
      if (tb.ifu_sm_safe_state !== 1'b1) fail($sformatf("%s: ifu_sm_safe_state low after the request", label));
      tb.safety_tests.measure_entry(label, tb.safety_tests.request_access_cycle);
    end
  endtask

  task automatic placement_test();
    int sets = active_test == "redirect_entry_meet" ? $size(REQUEST_CYCLES) : 1;
    int sets_placed = 0;
    tb.safety.ready_percent = 100;
    for (int set = 0; set < sets && sets_placed < REQUEST_SETS && error_count == 0; set++) begin
      longint unsigned chosen[$];
      measure(set, chosen);
      if (chosen.size() == 0 && active_test != "redirect_entry_meet")
        fail($sformatf("measuring run %0d found no event to place a flush against", set));
      if (chosen.size() > 0) sets_placed++;
      foreach (chosen[i])
        for (int offset = FIRST_OFFSET; offset < FIRST_OFFSET + OFFSETS && error_count == 0; offset++)
          place(set, chosen[i], offset);
    end
  endtask

  // Flushes right behind a mispredict, so that two or three back-end redirects come in a row
  task automatic chain_test();
    /*verilator no_inline_task*/
    while (!tb.backend.done && error_count == 0) begin
      @(negedge clk);
      if (tb.be_ifu_redirect_valid !== 1'b1 || tb.be_ifu_redirect.kind != REDIRECT_MISPREDICT
          || directed_flush_pending || !chance(30))
        continue;
      directed_flush_cache = 1'($urandom);
      directed_flush_pending = 1;
      chained_flushes++;
      if (!chance(50)) continue;
      @(negedge clk);
      if (directed_flush_pending) continue;
      directed_flush_cache = 1'($urandom);
      directed_flush_pending = 1;
      chained_flushes++;
    end
  endtask

  // Rename ready falls or rises from T-1 to T+2 around a flush in cycle T
  task automatic rename_test();
    /*verilator no_inline_task*/
    int next_case = 0;
    longint unsigned last_try = 0;
    while (!tb.backend.done && error_count == 0) begin
      int offset;
      bit rises;
      @(negedge clk);
      if (tb.backend.mode != tb.backend.MODE_NORMAL || directed_flush_pending || rename_case >= 0
          || tb.be_ifu_redirect_valid === 1'b1 || tb.backend.rename_plan.size() > 0 || cycle < last_try + TRY_SPACING)
        continue;
      last_try = cycle;
      offset = next_case / 2 + FIRST_OFFSET;
      rises = next_case % 2;

      // Ready for T-1 to T+5, the new level held for three cycles past T+2
      for (int step = -1; step <= 5; step++) tb.backend.rename_plan.push_back((step < offset) ? !rises : rises);
      rename_flush_cycle = cycle + 2;
      rename_case = next_case;
      next_case = (next_case + 1) % (2 * OFFSETS);
      @(negedge clk);
      directed_flush_cache = 1'($urandom);
      directed_flush_pending = 1;
    end
  endtask

  // Commit updates that name entries younger than X's in the cycle of a mispredict and the two
  // after it, where each is still free or not yet handed to fetch
  task automatic commit_test();
    /*verilator no_inline_task*/
    int next_offset = 0;
    while (!tb.backend.done && error_count == 0) begin
      logic [FTQ_INDEX_WIDTH-1:0] x_index;
      @(negedge clk);
      if (!tb.backend.mispredict_pending || tb.backend.mode != tb.backend.MODE_WRONG_PATH
          || tb.backend.mispredict_cycle > tb.backend.cycle + 1 || commit_offset >= 0
          || tb.backend.commit_plan.size() > 0 || tb.be_ifu_redirect_valid === 1'b1)
        continue;
      x_index = tb.backend.mispredict_redirect.ftq_index;
      for (int step = 0; step <= next_offset; step++) begin
        commit_plan_t planned;
        planned.replace = step == next_offset;
        planned.valid = 1'b1;
        planned.index = x_index + FTQ_INDEX_WIDTH'(step == 2 ? 2 : 1);
        tb.backend.commit_plan.push_back(planned);
      end
      commit_redirect_cycle = cycle + 1;
      commit_index = x_index + FTQ_INDEX_WIDTH'(next_offset == 2 ? 2 : 1);
      commit_offset = next_offset;
      next_offset = (next_offset + 1) % 3;
    end
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    case (name)
      "redirect_decoder_meet", "redirect_entry_meet", "redirect_fill_meet": begin
        placement_test();
        tb.backend.done = 1;
      end
      "redirect_chains": chain_test();
      "redirect_rename_meet": rename_test();
      "redirect_commit_meet": commit_test();
      default: wait_cycles(100);
    endcase
    finished = 1;
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(finished, "the redirect sequence ran to its end");
    require(tb.monitor.first_lanes_checked > 0, "first lanes after redirects compared by the port monitor");
    if (placed_test(name)) begin
      int wanted = name == "redirect_entry_meet" ? REQUEST_SETS : PLACED_EVENTS;
      for (int offset = 0; offset < OFFSETS; offset++)
        require(placed[offset] >= wanted, $sformatf("%0d flushes placed at offset %0d from an event (%0d)", wanted,
                                                     offset + FIRST_OFFSET, placed[offset]));
      require(checks > 0, "outcomes after the placed flushes compared");
    end
    case (name)
      "redirect_response_meet": begin
        for (int port = 0; port < 2; port++)
          for (int offset = 0; offset < OFFSETS; offset++)
            require(response_meets[port][offset] >= RESPONSE_MEETS,
                    $sformatf("%0d %s responses with a back-end redirect at offset %0d (%0d)", RESPONSE_MEETS,
                              port == 0 ? "iTLB" : "L1I", offset + FIRST_OFFSET, response_meets[port][offset]));
        require(tb.monitor.dropped_translations > 0, "translations dropped at a redirect seen by the port monitor");
      end
      "redirect_chains": begin
        require(chain_runs[2] >= CHAIN_RUNS, $sformatf("%0d runs of two back-end redirects (%0d)", CHAIN_RUNS, chain_runs[2]));
        require(chain_runs[3] >= CHAIN_RUNS, $sformatf("%0d runs of three back-end redirects (%0d)", CHAIN_RUNS, chain_runs[3]));
        require(mispredict_chain_runs[2] >= MISPREDICT_CHAIN_RUNS,
                $sformatf("%0d mispredicts followed by one flush (%0d)", MISPREDICT_CHAIN_RUNS, mispredict_chain_runs[2]));
        require(mispredict_chain_runs[3] >= MISPREDICT_CHAIN_RUNS,
                $sformatf("%0d mispredicts followed by two flushes (%0d)", MISPREDICT_CHAIN_RUNS, mispredict_chain_runs[3]));
      end
      "redirect_rename_meet":
        for (int offset = 0; offset < OFFSETS; offset++)
          for (int rises = 0; rises < 2; rises++)
            require(rename_meets[offset][rises] >= RENAME_MEETS,
                    $sformatf("%0d flushes with valid lanes and rename ready %s at offset %0d (%0d)", RENAME_MEETS,
                              rises ? "rising" : "falling", offset + FIRST_OFFSET, rename_meets[offset][rises]));
      "redirect_commit_meet":
        for (int offset = 0; offset < OFFSETS; offset++)
          require(commit_meets[offset] >= COMMIT_MEETS,
                  $sformatf("%0d mispredicts with a commit update at offset %0d (%0d)", COMMIT_MEETS,
                            offset + FIRST_OFFSET, commit_meets[offset]));
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    if (placed_test(active_test))
      $display("redirect: flushes at T-1..T+2 placed %0d %0d %0d %0d, not placed %0d %0d %0d %0d, event kept %0d %0d %0d %0d, %0d outcomes compared",
               placed[0], placed[1], placed[2], placed[3], unplaced[0], unplaced[1], unplaced[2], unplaced[3],
               event_kept[0], event_kept[1], event_kept[2], event_kept[3], checks);
    if (active_test == "redirect_response_meet")
      $display("redirect: back-end redirects at T-1..T+2 of an iTLB response %0d %0d %0d %0d, of an L1I response %0d %0d %0d %0d",
               response_meets[0][0], response_meets[0][1], response_meets[0][2], response_meets[0][3],
               response_meets[1][0], response_meets[1][1], response_meets[1][2], response_meets[1][3]);
    if (active_test == "redirect_chains")
      $display("redirect: runs of 1, 2 and 3 or more back-end redirects %0d %0d %0d, led by a mispredict %0d %0d %0d, %0d chained flushes",
               chain_runs[1], chain_runs[2], chain_runs[3], mispredict_chain_runs[1], mispredict_chain_runs[2],
               mispredict_chain_runs[3], chained_flushes);
    if (active_test == "redirect_rename_meet")
      $display("redirect: flushes with valid lanes and rename ready falling at T-1..T+2 %0d %0d %0d %0d, rising %0d %0d %0d %0d, %0d not placed",
               rename_meets[0][0], rename_meets[1][0], rename_meets[2][0], rename_meets[3][0], rename_meets[0][1],
               rename_meets[1][1], rename_meets[2][1], rename_meets[3][1], rename_unplaced);
    if (active_test == "redirect_commit_meet")
      $display("redirect: mispredicts with a commit update at T-1 (own) %0d, naming X+1 at T %0d, X+1 at T+1 %0d, X+2 at T+2 %0d, %0d not placed",
               commit_meets[0], commit_meets[1], commit_meets[2], commit_meets[3], commit_unplaced);
  endfunction

endmodule
