// Top-level cases for rare cover points and training bursts

module kh_cover_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned FAST_INTERVAL = 1024;
  localparam int unsigned SLICES = 92;
  localparam int unsigned SPARE_SLOTS = 10;
  localparam int unsigned PASS_OPERATIONS = 57_280;
  localparam int unsigned ENTRY_LIMIT = 64;
  localparam int unsigned SETTLE_CYCLES = 100;
  localparam int unsigned FILL_LIMIT = 4000;
  localparam int unsigned SOURCE_BTB = 1;
  localparam int unsigned SOURCE_RETIRE_LIMIT = 12;
  localparam int unsigned RETIRED = 2;
  localparam int unsigned FATAL = 3;
  localparam int unsigned STUCK_ROW = 7;
  localparam int unsigned STUCK_WAY = 2;
  localparam int unsigned STUCK_BIT = kh_bpu_pkg::BTB_CODE_WIDTH * STUCK_WAY + 20;
  localparam logic [3:0] SOFTWARE_MASK = 4'b0001;
  localparam logic [FTQ_INDEX_WIDTH:0] FTQ_ALL = (FTQ_INDEX_WIDTH + 1)'(FTQ_DEPTH);
  localparam logic [PC_WIDTH-1:0] QUEUE_BASE = 40'h00_800a_0000;
  localparam int unsigned BANK_STRIDE = WINDOW_BYTES * BTB_BANKS;
  localparam int unsigned CHAIN_BLOCKS = 12;
  localparam int unsigned CHAIN_SHORT = 5;
  localparam int unsigned HOLD_PASSES = 200;
  localparam int unsigned QUEUE_ROUNDS = 20;
  localparam int unsigned FILL_LIMIT_CYCLES = 600;
  localparam int unsigned DRAIN_CYCLES = 300;

  string active_test;
  bit busy;
  int unsigned checks;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"bist_retire_refused", "safe_ftq_all_entries", "train_queue_burst"};
  endfunction

  // Fast memories and no random register traffic or pin toggles, which would move the safe state
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    busy = 1;
    apb_permille = 0;
    safe_pin_permille = 0;
    mispredict_max_delay = 8;
    case (name)
      "safe_ftq_all_entries": begin
        l1i_max_latency = 1;
        l1i_ready_percent = 100;
        itlb_max_latency = 1;
        itlb_ready_percent = 100;
        rename_stall_percent = 0;
        rename_burst_percent = 0;
        commit_latency = 6;
        tb.trace_length = 8000;
      end
      "train_queue_burst": begin
        l1i_max_latency = 1;
        l1i_ready_percent = 100;
        itlb_max_latency = 1;
        itlb_ready_percent = 100;
        rename_stall_percent = 0;
        rename_burst_percent = 0;
        commit_latency = 6;
        mispredict_max_delay = 4;
      end
      default: tb.trace_length = 100000;
    endcase
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    if (name == "train_queue_burst") queue_program();
    else tb.random_program(tb.make_mix(30, 12, 0, 70), 0);
    return 1;
  endfunction

  // Each round runs a chain of one-window blocks, each ending in a jump to the next, in windows that
  // no earlier round used and whose sets all lie in BTB bank 0. The chain ends in a loop of two
  // one-window blocks, also in bank 0, that leaves through an indirect jump to the next round's chain.
  // Each lookup of the loop names a set that the last lookup did not, so the loop reads bank 0 in
  // every cycle. Fresh windows keep the chain out of the uBTB and the BTB, so that every chain jump
  // is found by the decoder, whose redirect is what makes training allocate it. With +short_chain
  // the chain has five blocks, which fit the FTQ while commit is held, so the loop runs during the
  // whole burst. The long chain leaves its later blocks to come after the release.
  logic [PC_WIDTH-1:0] chain_windows[QUEUE_ROUNDS][CHAIN_BLOCKS];
  logic [PC_WIDTH-1:0] hold_first;
  logic [PC_WIDTH-1:0] hold_second;
  int round_starts[$];
  int chain_block_of[logic [PC_WIDTH-1:0]];
  int unsigned chain_length = CHAIN_BLOCKS;

  function automatic void queue_program();
    /*verilator no_inline_task*/
    if ($test$plusargs("short_chain")) chain_length = CHAIN_SHORT;
    hold_first = QUEUE_BASE + BANK_STRIDE * (QUEUE_ROUNDS * CHAIN_BLOCKS + 2);
    hold_second = hold_first + BANK_STRIDE;

    // Code
    for (int round = 0; round < QUEUE_ROUNDS; round++) begin
      for (int block = 0; block < CHAIN_BLOCKS; block++)
        chain_windows[round][block] = QUEUE_BASE + BANK_STRIDE * (round * CHAIN_BLOCKS + block + 1);
      for (int block = 0; block < chain_length; block++) begin
        logic [PC_WIDTH-1:0] window = chain_windows[round][block];
        logic [PC_WIDTH-1:0] next = block < chain_length - 1 ? chain_windows[round][block + 1] : hold_first;
        for (int slot = 0; slot < 7; slot++) add_slot(window + 4 * slot, enc_i(slot + 1, 1, 0, 1, 7'h13), SLOT_PLAIN);
        add_slot(window + 28, enc_j(int'(next - (window + 28)), 0), SLOT_PLAIN);
        chain_block_of[window + 28] = block;
        if (first_set(window) % BTB_BANKS != 0) fail("a chain window is outside BTB bank 0");
      end
    end
    add_slot(hold_first, enc_j(int'(hold_second - hold_first), 0), SLOT_PLAIN);
    add_slot(hold_second, enc_b(int'(hold_first - hold_second), 0, 1, 1), SLOT_PLAIN);
    add_slot(hold_second + 4, enc_i(0, 5, 0, 0, 7'h67), SLOT_PLAIN);
    region_low = QUEUE_BASE;
    region_high = hold_second + WINDOW_BYTES;
    if (first_set(hold_first) % BTB_BANKS != 0 || first_set(hold_second) % BTB_BANKS != 0)
      fail("a loop window is outside BTB bank 0");

    // Committed path
    trace.delete();
    for (int round = 0; round < QUEUE_ROUNDS; round++) begin
      round_starts.push_back(trace.size());
      for (int block = 0; block < chain_length; block++)
        for (int slot = 0; slot < 8; slot++) trace.push_back(chain_windows[round][block] + 4 * slot);
      for (int pass = 0; pass < HOLD_PASSES; pass++) begin
        trace.push_back(hold_first);
        trace.push_back(hold_second);
      end
      trace.push_back(hold_second + 4);
    end
    $display("program: %0d rounds of %0d chain jumps, each in its own set of BTB bank 0, and a loop of two blocks in sets %0d and %0d",
             QUEUE_ROUNDS, chain_length, first_set(hold_first), first_set(hold_second));
  endfunction

  function automatic logic [BTB_SET_WIDTH-1:0] first_set(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    return kh_ref_pkg::reference_btb_set(window, window);
  endfunction

  function automatic logic [BTB_ROW_WIDTH-1:0] btb_row(logic [BTB_SET_WIDTH-1:0] set);
    /*verilator no_inline_task*/
    case (set[BTB_BANK_WIDTH-1:0])
      0: return tb.dut.u_bpu.u_btb.g_bank[0].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      1: return tb.dut.u_bpu.u_btb.g_bank[1].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      2: return tb.dut.u_bpu.u_btb.g_bank[2].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      default: return tb.dut.u_bpu.u_btb.g_bank[3].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
    endcase
  endfunction

  // Way of the window's set that holds its jump, or -1
  function automatic int jump_way(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    logic [BTB_ROW_WIDTH-1:0] row_bits = btb_row(first_set(window));
    for (int way = 0; way < BTB_WAYS; way++) begin
      btb_entry_t entry = btb_entry_t'(row_bits[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
      if (entry.valid && entry.tag == kh_ref_pkg::reference_btb_tag(window) && entry.cfi == CFI_JUMP) return way;
    end
    return -1;
  endfunction

  // Port and stage observations
  longint unsigned cycle;
  int unsigned refusals;
  int unsigned retirements;
  int unsigned safe_entries;
  int unsigned all_entries_cycles;
  int unsigned all_entries_written;
  int unsigned full_ready_cycles;
  int unsigned most_entries;
  int unsigned entries_at_restart;
  logic [FTQ_INDEX_WIDTH:0] occupied_q;
  int unsigned bursts;
  int unsigned full_bursts;
  int unsigned queue_drops;
  int unsigned allocations_seen;
  int unsigned allocations_missing;
  int unsigned allocations_due;
  int unsigned lost_rounds;
  bit redirected[CHAIN_BLOCKS];
  longint unsigned redirect_cycle[CHAIN_BLOCKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      occupied_q <= '0;
    end else if (active_test != "") begin
      logic [FTQ_INDEX_WIDTH:0] occupied;
      cycle++;
      occupied = tb.dut.u_cover_points.ftq_occupied_count;
      occupied_q <= occupied;

      // BIST outcomes and the refusals among them
      if (tb.dut.u_cover_points.bist_fault_valid === 1'b1) begin
        if (tb.dut.u_cover_points.bist_retire_refused === 1'b1) begin
          refusals++;
          $display("progress: cycle %0d BIST hard fault, retirement refused", cycle);
        end else if (tb.dut.u_cover_points.bist_fault_retire === 1'b1) begin
          retirements++;
          $display("progress: cycle %0d BIST hard fault, way retired", cycle);
        end
      end

      // Safe-state entries and the entries the restart keeps
      if (tb.dut.u_cover_points.safety_entry_start === 1'b1) begin
        safe_entries++;
        entries_at_restart = occupied;
      end

      // All 16 entries held: the queue must refuse P3 while they are
      if (occupied == FTQ_ALL) begin
        all_entries_cycles++;
        if (occupied_q != FTQ_ALL) begin
          all_entries_written++;
          $display("progress: cycle %0d all %0d FTQ entries held, safe state %0b", cycle, FTQ_DEPTH,
                   tb.ifu_sm_safe_state);
        end
        if (tb.dut.ftq_bpu_ready !== 1'b0) begin
          full_ready_cycles++;
          fail($sformatf("cycle %0d: FTQ ready to the predictor with all %0d entries held", cycle, FTQ_DEPTH));
        end
        if (tb.ifu_sm_safe_state !== 1'b1)
          fail($sformatf("cycle %0d: all %0d FTQ entries held outside safe state", cycle, FTQ_DEPTH));
      end
      if (occupied > most_entries) most_entries = occupied;

      // Decoder redirects at chain jumps that write the transfer record, each of which must allocate
      // the jump's way
      if (tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1 && tb.dut.u_ftq.deliver_ftq_redirect_source_valid === 1'b1
          && tb.dut.u_ftq.deliver_ftq_redirect.retry === 1'b0 && tb.be_ifu_redirect_valid !== 1'b1
          && chain_block_of.exists(tb.dut.u_ftq.deliver_ftq_redirect_source.pc)) begin
        int block;
        block = chain_block_of[tb.dut.u_ftq.deliver_ftq_redirect_source.pc];
        redirected[block] = 1;
        redirect_cycle[block] = cycle;
      end
    end
  end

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

  task automatic field(string register, string name, output logic [31:0] value);
    /*verilator no_inline_task*/
    logic [31:0] raw;
    rd(register, raw);
    value = get(raw, register, name);
  endtask

  function automatic void expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    /*verilator no_inline_task*/
    checks++;
    if (seen !== expected) fail($sformatf("%s: read %0h, expected %0h", what, seen, expected));
  endfunction

  // Poll a field until it holds a value
  task automatic wait_field(string register, string name, logic [31:0] expected, longint unsigned limit,
                            string what);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start = cycle;
    checks++;
    while (cycle - start < limit && error_count == 0) begin
      field(register, name, value);
      if (value == expected) return;
      wait_cycles(64);
    end
    if (error_count == 0)
      fail($sformatf("%s: %s.%s did not reach %0h within %0d cycles (last read %0h)", what, register, name,
                     expected, limit, value));
  endtask

  // Passes counted by BIST_STATUS.PASSES
  task automatic wait_passes(int passes, longint unsigned limit, string what);
    /*verilator no_inline_task*/
    logic [31:0] first, now_value;
    longint unsigned start = cycle;
    field("BIST_STATUS", "PASSES", first);
    checks++;
    while (cycle - start < limit && error_count == 0) begin
      wait_cycles(256);
      field("BIST_STATUS", "PASSES", now_value);
      if (16'(now_value - first) >= passes) return;
    end
    if (error_count == 0) fail($sformatf("%s: %0d BIST passes did not end within %0d cycles", what, passes, limit));
  endtask

  // A stuck bit in a BTB way while software has retired another and the limit allows one: BIST must
  // find the fault, the retirement must be refused with safe state, and the unit must stay there
  // until the limit is raised, which lets the next pass retire the way and leave safe state
  task automatic retire_refused_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned from;
    int unsigned refusals_at_entry;

    // Fast slices and the limits
    wr("SLICE_INTERVAL", FAST_INTERVAL);
    wait_field("STATUS", "INIT_DONE", 1, 3000, "init sweep");
    wr("WAY_LIMIT", 0);
    wr("RETIRE", SOFTWARE_MASK);
    wr("RETIRE_LIMIT", 1);
    field("RETIRE", "MASK", value);
    expect_value("RETIRE.MASK after the software write", value, SOFTWARE_MASK);
    field("RETIRE_LIMIT", "LIMIT", value);
    expect_value("RETIRE_LIMIT.LIMIT", value, 1);

    // Stuck bit, then the refusal and the entry
    from = tb.safety.cycle;
    tb.dut.u_bpu.u_btb.g_bank[0].u_ram.stick_bit(STUCK_ROW, STUCK_BIT, 1'b0);
    $display("progress: BTB bank 0 row %0d way %0d bit %0d stuck at 0, way 0 retired by software, RETIRE_LIMIT 1",
             STUCK_ROW, STUCK_WAY, STUCK_BIT);
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, (SLICES + SPARE_SLOTS + 8) * FAST_INTERVAL,
               "safe state after the refused retirement");
    if (error_count > 0) return;
    refusals_at_entry = refusals;
    checks++;
    if (refusals == 0) fail("safe state without a refused BIST retirement");
    field("SAFE_STATUS", "SOURCE", value);
    expect_value("SAFE_STATUS.SOURCE after the refusal", value, SOURCE_RETIRE_LIMIT);
    rd("BIST_FAULT", value);
    expect_value("BIST_FAULT.ARRAY", get(value, "BIST_FAULT", "ARRAY"), SOURCE_BTB);
    expect_value("BIST_FAULT.ROW", get(value, "BIST_FAULT", "ROW"), STUCK_ROW);
    expect_value("BIST_FAULT.BIT", get(value, "BIST_FAULT", "BIT"), STUCK_BIT);
    field("RETIRE", "MASK", value);
    expect_value("RETIRE.MASK after the refusal", value, SOFTWARE_MASK);
    field("ERROR_STATUS_0", "BTB", value);
    expect_value("ERROR_STATUS_0.BTB retired and fatal bits after the refusal", value & 4'b1100, 4'b0000);
    field("ERROR_STATUS_1", "RETIRE_LIMIT", value);
    expect_value("ERROR_STATUS_1.RETIRE_LIMIT fatal bit", value & 4'b1000, 4'b1000);

    // Held in safe state while the limit stays, with REENABLE written
    $display("progress: REENABLE with the limit unchanged");
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_passes(2, 4 * PASS_OPERATIONS, "passes in safe state with the fault refused");
    if (error_count > 0) return;
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE with the retirement still refused", value, 1);
    field("SAFE_STATUS", "CLEAN_PASS", value);
    expect_value("SAFE_STATUS.CLEAN_PASS with the retirement still refused", value, 0);
    field("SAFE_STATUS", "REENABLE", value);
    expect_value("SAFE_STATUS.REENABLE after a refusal in safe state", value, 0);
    field("RETIRE", "MASK", value);
    expect_value("RETIRE.MASK with the retirement still refused", value, SOFTWARE_MASK);
    checks++;
    if (refusals <= refusals_at_entry)
      fail($sformatf("no refusal in the passes of safe state (%0d at entry, %0d now)", refusals_at_entry, refusals));

    // A raised limit lets BIST retire the way, and the refusals in safe state cleared the exit
    // permission, so REENABLE is written again before the clean pass can end safe state
    $display("progress: RETIRE_LIMIT 2");
    wr("RETIRE_LIMIT", 2);
    wait_field("RETIRE", "MASK", SOFTWARE_MASK | 4'(1 << STUCK_WAY), 2 * PASS_OPERATIONS, "retirement after the raised limit");
    field("ERROR_STATUS_0", "BTB", value);
    expect_value("ERROR_STATUS_0.BTB retired bit after the raised limit", value & 4'b1100, 4'b0100);
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_field("SAFE_STATUS", "SAFE_STATE", 0, 4 * PASS_OPERATIONS, "exit after the retirement");
    if (error_count > 0) return;
    checks++;
    if (tb.backend.done) fail("trace ended before the exit, so the uops after it were not checked");

    // Events: one retirement-limit fatal, one retirement by BIST
    checks++;
    if (tb.safety.count_events(SOURCE_RETIRE_LIMIT, FATAL, from) != 1)
      fail($sformatf("%0d retirement-limit fatal events, expected 1", tb.safety.count_events(SOURCE_RETIRE_LIMIT, FATAL, from)));
    checks++;
    if (tb.safety.count_events(SOURCE_BTB, RETIRED, from) != 1)
      fail($sformatf("%0d BTB retired events, expected 1", tb.safety.count_events(SOURCE_BTB, RETIRED, from)));
    wait_cycles(3000);
  endtask

  // Commit held until the FTQ holds 15 routed entries whose uops have all entered the delivery
  // queue, then a safe-state request: the restart keeps the 15 and its first block takes the sixteenth
  task automatic all_entries_test();
    /*verilator no_inline_task*/
    int unsigned saved_commit = commit_latency;
    int unsigned settled = 0;
    longint unsigned start;
    longint unsigned request_cycle;
    longint unsigned first_request = 0;
    logic [PC_WIDTH-1:0] resume_window;
    int unsigned held;

    wait_cycles(3000);
    commit_latency = 100000;
    $display("progress: cycle %0d commit held", cycle);

    // Settle: 15 entries, nothing to route and no uop left to deliver
    start = cycle;
    while (settled < SETTLE_CYCLES && cycle - start < FILL_LIMIT && error_count == 0) begin
      @(posedge clk);
      if (tb.dut.u_cover_points.ftq_occupied_count == FTQ_ALL - 1 && tb.ifu_rename_valid == '0
          && !tb.be_ifu_redirect_valid && tb.backend.mode.name() == "MODE_NORMAL")
        settled++;
      else
        settled = 0;
    end
    checks++;
    if (settled < SETTLE_CYCLES) begin
      fail($sformatf("FTQ did not settle at %0d delivered entries within %0d cycles (holds %0d)", FTQ_DEPTH - 1,
                     FILL_LIMIT, tb.dut.u_cover_points.ftq_occupied_count));
      return;
    end
    held = tb.dut.u_cover_points.ftq_occupied_count;
    resume_window = window_base(trace[tb.backend.position]);
    $display("progress: cycle %0d FTQ holds %0d entries, resume at %h", cycle, held, trace[tb.backend.position]);

    // Request and the first safe-state fetch of the resume window
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    request_cycle = cycle;
    start = cycle;
    while (cycle - start < 4 * ENTRY_LIMIT && all_entries_written == 0 && error_count == 0) begin
      @(posedge clk);
      #0.1;
      if (first_request == 0 && tb.ifu_sm_safe_state && tb.ifu_itlb_req_valid
          && tb.ifu_itlb_req_vaddr == resume_window)
        first_request = cycle;
    end
    checks++;
    if (safe_entries == 0) fail("no safe-state entry after the request");
    checks++;
    if (entries_at_restart != held)
      fail($sformatf("%0d entries held at the safe-state entry, %0d before the request", entries_at_restart, held));
    checks++;
    if (all_entries_written == 0) begin
      fail($sformatf("the first block after the restart did not take the sixteenth entry (most held %0d)",
                     most_entries));
      return;
    end
    while (first_request == 0 && cycle - request_cycle < 4 * ENTRY_LIMIT) begin
      @(posedge clk);
      #0.1;
      if (tb.ifu_itlb_req_valid && tb.ifu_itlb_req_vaddr == resume_window) first_request = cycle;
    end
    checks++;
    if (first_request == 0 || first_request - request_cycle > ENTRY_LIMIT)
      fail($sformatf("resume window %h requested %0d cycles after the request, the limit is %0d", resume_window,
                     first_request == 0 ? -1 : int'(first_request - request_cycle), ENTRY_LIMIT));
    else
      $display("progress: resume window %h requested %0d cycles after the request", resume_window,
               first_request - request_cycle);

    // Hold a while longer with every entry taken, then commit again
    wait_cycles(200);
    checks++;
    if (tb.dut.u_cover_points.ftq_occupied_count != FTQ_ALL)
      fail($sformatf("FTQ holds %0d entries with commit held, expected %0d", tb.dut.u_cover_points.ftq_occupied_count,
                     FTQ_DEPTH));
    commit_latency = saved_commit;
    foreach (tb.backend.commit_queue[i]) tb.backend.commit_queue[i].due = tb.backend.cycle + commit_latency;
    $display("progress: cycle %0d commit released", cycle);
    start = cycle;
    while (tb.dut.u_cover_points.ftq_occupied_count >= FTQ_ALL - 1 && cycle - start < 500) @(posedge clk);
    checks++;
    if (tb.dut.u_cover_points.ftq_occupied_count >= FTQ_ALL - 1)
      fail("FTQ did not drain below 15 entries within 500 cycles of the commit release");
    wait_cycles(2000);
  endtask

  // Commit held while a round's chain and the loop fill the FTQ, then released, so that the chain
  // trains in consecutive cycles while the loop's lookups hold bank 0 against the BTB writes. Every
  // chain jump that a decoder redirect found and that is missing from the BTB after the burst must
  // be matched by a write dropped on a full queue.
  task automatic queue_burst_test();
    /*verilator no_inline_task*/
    int unsigned saved_commit = commit_latency;
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);
    wait_field("STATUS", "INIT_DONE", 1, 3000, "init sweep");
    $display("progress: periodic BIST off, init sweep done at trace position %0d", tb.backend.committed_position);
    for (int round = 1; round < QUEUE_ROUNDS && error_count == 0; round++) begin
      logic [PERF_COUNTER_WIDTH-1:0] drops_before;
      longint unsigned start;
      int unsigned drops;
      int unsigned missing;
      int unsigned due;

      // Hold commit from the round's first chain uop until the loop has followed the chain
      while (tb.backend.position < round_starts[round] && !tb.backend.done) @(posedge clk);
      if (tb.backend.done) break;
      foreach (redirected[block]) redirected[block] = 0;
      commit_latency = 100_000;
      start = cycle;
      while (tb.backend.position < round_starts[round] + 8 * chain_length + 2 && cycle - start < FILL_LIMIT_CYCLES)
        @(posedge clk);
      wait_cycles(20);
      drops_before = tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count;

      // Release in a burst, and let the chain train
      $display("progress: round %0d, commit released in cycle %0d", round, cycle);
      commit_latency = saved_commit;
      foreach (tb.backend.commit_queue[i]) tb.backend.commit_queue[i].due = tb.backend.cycle + commit_latency;
      wait_cycles(DRAIN_CYCLES);
      drops = int'(PERF_COUNTER_WIDTH'(tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count - drops_before));

      // Allocations that redirects asked for, held against drops
      missing = 0;
      due = 0;
      for (int block = 0; block < chain_length; block++) begin
        if (!redirected[block]) continue;
        due++;
        if (jump_way(chain_windows[round][block]) < 0) begin
          missing++;
          $display("progress: round %0d: jump of chain block %0d at %h, found by a decoder redirect in cycle %0d, is not in BTB set %0d",
                   round, block, chain_windows[round][block] + 28, redirect_cycle[block], first_set(chain_windows[round][block]));
        end
      end
      bursts++;
      queue_drops += drops;
      allocations_due += due;
      allocations_seen += due - missing;
      allocations_missing += missing;
      if (drops > 0) full_bursts++;
      checks++;
      if (missing > drops) begin
        lost_rounds++;
        $display("progress: round %0d: %0d of the %0d chain jumps that a decoder redirect found are missing from the BTB %0d cycles after the burst, and %0d writes were dropped",
                 round, missing, due, DRAIN_CYCLES, drops);
      end
      $display("progress: round %0d, %0d chain jumps redirected, %0d writes dropped on a full BTB queue, %0d of the jumps missing",
               round, due, drops, missing);
    end
    checks++;
    if (error_count == 0 && bursts < QUEUE_ROUNDS - 1) fail($sformatf("%0d commit bursts ran, expected %0d", bursts, QUEUE_ROUNDS - 1));
  endtask

  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      "bist_retire_refused": retire_refused_test();
      "safe_ftq_all_entries": all_entries_test();
      "train_queue_burst": queue_burst_test();
      default: ;
    endcase
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(checks > 0, "cover test made its checks");
    case (name)
      "bist_retire_refused": begin
        require(refusals >= 2, $sformatf("a refusal at the entry and another in safe state, saw %0d", refusals));
        require(retirements == 1, $sformatf("one BIST retirement after the raised limit, saw %0d", retirements));
        require(tb.dut.u_cover_points.c_bist_retirement_refused_hits > 0, "c_bist_retirement_refused hit");
      end
      "safe_ftq_all_entries": begin
        require(all_entries_written == 1, $sformatf("all %0d entries taken once, saw %0d", FTQ_DEPTH, all_entries_written));
        require(full_ready_cycles == 0, "no ready to the predictor while all entries are held");
        require(tb.dut.u_cover_points.c_ftq_all_entries_hits > 0, "c_ftq_all_entries hit");
      end
      "train_queue_burst": begin
        require(lost_rounds == 0, $sformatf("no round with more chain jumps lost than writes dropped, saw %0d", lost_rounds));
        require(allocations_due >= bursts, "chain jumps redirected in the bursts");

        // Stimulus shortfall, kept apart from the checks above so that it fails with its own line
        require(full_bursts > 0,
                $sformatf("a commit burst of %0d-block chains filled the BTB training queue so that it dropped a write",
                          chain_length));
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    if (active_test == "train_queue_burst")
      $display("cover tests: %0d commit bursts, %0d with a write dropped on a full BTB queue, %0d writes dropped, %0d chain jumps redirected, %0d of them held and %0d missing, %0d rounds with more missing than dropped",
               bursts, full_bursts, queue_drops, allocations_due, allocations_seen, allocations_missing, lost_rounds);
    $display("cover tests: %0d checks, %0d refused and %0d granted BIST retirements, %0d safe-state entries",
             checks, refusals, retirements, safe_entries);
    $display("cover tests: all FTQ entries held in %0d cycles from %0d writes, %0d entries held at the last entry, most held %0d",
             all_entries_cycles, all_entries_written, entries_at_restart, most_entries);
  endfunction

endmodule
