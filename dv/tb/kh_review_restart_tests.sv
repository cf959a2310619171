// Restart-path review cases at the top level

module kh_review_restart_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] CHAIN_BASE = 40'h00_8008_0000;
  localparam int unsigned CHAIN_STAGES = 8;
  localparam int unsigned KEEP_ENTRIES = 14;
  localparam int unsigned WATCH_CYCLES = 100;
  localparam int unsigned CODE_WIDTH = kh_bpu_pkg::BTB_CODE_WIDTH;
  localparam int unsigned BTB_BANKS = kh_bpu_pkg::BTB_BANKS;
  localparam int unsigned SECDED_DATA = kh_ecc_pkg::SECDED_DATA_WIDTH;

  string active_test;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"restart_cancel", "restart_cancel_fault", "restart_keep14"};
  endfunction

  // Fast memories as in the other restart tests; the long commit latency fills the FTQ
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    l1i_max_latency = 1;
    l1i_ready_percent = 100;
    itlb_max_latency = 1;
    itlb_ready_percent = 100;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 4;
    commit_latency = 6;
    apb_permille = 0;
    safe_pin_permille = 0;
    tb.trace_length = 12000;
    if (name == "restart_cancel_fault") target_fault_permille = 60;
    if (name == "restart_keep14") begin
      commit_latency = 120;
      tb.trace_length = 30000;
    end
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    if (name inside {"restart_cancel", "restart_cancel_fault"}) tb.restart_tests.build_ring(name);
    else build_window_chain();
    $display("program: %s, commit latency %0d", name, commit_latency);
    return 1;
  endfunction

  // Chain of one-window stages, each ending in a branch over the next stage. Every branch of a round
  // takes the round's outcome, drawn at random, so the first branch of a round mispredicts often. The
  // restart lands on a stage whose branch lies in the first block, and the tagged tables, which see
  // the round's outcome in the history, override the bimodal guess for it in P2.
  function automatic void build_window_chain();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] landings[CHAIN_STAGES];
    logic [PC_WIDTH-1:0] branches[CHAIN_STAGES];
    logic [PC_WIDTH-1:0] jump;
    int round;
    int stage;
    bit taken_round;
    for (stage = 0; stage < CHAIN_STAGES; stage++) begin
      landings[stage] = CHAIN_BASE + WINDOW_BYTES * stage;
      branches[stage] = landings[stage] + WINDOW_BYTES - 2;
    end
    for (stage = 0; stage < CHAIN_STAGES; stage++) begin
      for (logic [PC_WIDTH-1:0] pc = landings[stage]; pc < branches[stage]; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      add_slot(branches[stage],
               {16'h0, enc_cbranch(1'b0, 0, int'(landings[(stage + 2) % CHAIN_STAGES] - branches[stage]))},
               SLOT_PLAIN);
    end
    jump = CHAIN_BASE + WINDOW_BYTES * CHAIN_STAGES;
    add_slot(jump, enc_j(int'(landings[0] - jump), 0), SLOT_PLAIN);
    region_low = CHAIN_BASE;
    region_high = jump + 4;

    trace.delete();
    round = 0;
    stage = 0;
    taken_round = 1;
    while (trace.size() < tb.trace_length) begin
      for (logic [PC_WIDTH-1:0] pc = landings[stage]; pc <= branches[stage]; pc += 2) trace.push_back(pc);
      if (taken_round) begin
        stage += 2;
      end else begin
        stage += 1;
        if (stage == CHAIN_STAGES) trace.push_back(jump);
      end
      if (stage >= CHAIN_STAGES) begin
        stage -= CHAIN_STAGES;
        round++;
        taken_round = $urandom_range(1, 0);
      end
    end
  endfunction

  // Restart-path events, from stage registers; they count stimulus and place the checks

  longint unsigned cycle;
  bit first_open;
  bit first_from_backend;
  bit first_fault;
  int unsigned first_keep;
  logic [PC_WIDTH-1:0] first_pc;
  bit cancel_open;
  longint unsigned cancel_cycle;
  logic [PC_WIDTH-1:0] cancel_pc;
  bit early_after_cancel;

  int unsigned backend_restarts;
  int unsigned keep_histogram[FTQ_DEPTH + 1];
  int unsigned first_cancels;
  int unsigned fault_cancels;
  int unsigned cancels_routed_early;
  int unsigned cancel_decoder_redirects;
  int unsigned first_overrides;
  int unsigned keep_first_overrides;
  int unsigned keep_first_waits;
  int unsigned upsets_placed;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_open = 0;
      cancel_open = 0;
    end else if (active_test != "") begin
      cycle++;

      // A back-end squash, and the entries it keeps
      if (tb.dut.u_deliver.squash.valid === 1'b1 && tb.dut.u_deliver.squash.from_backend === 1'b1) begin
        int unsigned keep;
        backend_restarts++;
        keep = tb.dut.u_ftq.truncate_backend === 1'b1 ? int'(tb.dut.u_ftq.truncate_offset) + 1 : 0;
        if (keep > FTQ_DEPTH) keep = FTQ_DEPTH;
        keep_histogram[keep]++;
        first_keep = keep;
        first_from_backend = 1;
        first_fault = tb.dut.u_ftq.be_ftq_redirect.target_fault != TARGET_FAULT_NONE;
      end else if (tb.dut.u_deliver.squash.valid === 1'b1) begin
        first_from_backend = 0;
        first_fault = 0;
        first_keep = 0;
      end

      // The first block after a restart, until P3 writes it
      if (tb.dut.u_bpu.ftq_bpu_restart_valid === 1'b1) begin
        first_open = 1;
        first_pc = tb.dut.u_ftq.restart_next.pc;
        cancel_open = 0;
      end else if (first_open) begin
        if (tb.dut.u_bpu.valid_p2 === 1'b1 && tb.dut.u_bpu.pc_p2 == first_pc) begin
          if (tb.dut.u_bpu.cancel_p2 === 1'b1 && first_from_backend) begin
            first_cancels++;
            if (first_fault) fault_cancels++;
            cancel_open = 1;
            cancel_cycle = cycle;
            cancel_pc = first_pc;
            early_after_cancel = 0;
            $display("progress: cycle %0d first block at %h cancelled in P2 after a back-end restart%s", cycle, first_pc,
                     first_fault ? " with a target fault" : "");
          end
          if (tb.dut.u_bpu.override_p2 === 1'b1) begin
            first_overrides++;
            if (first_from_backend && first_keep >= KEEP_ENTRIES) begin
              keep_first_overrides++;
              $display("progress: cycle %0d first block at %h overridden in P2 after a mispredict that keeps %0d entries",
                       cycle, first_pc, first_keep);
            end
          end
        end
        if (tb.dut.u_bpu.valid_p3 === 1'b1 && tb.dut.ftq_bpu_ready !== 1'b1 && first_keep >= KEEP_ENTRIES)
          keep_first_waits++;
        if (tb.dut.bpu_ftq_write_valid_p3 === 1'b1 && tb.dut.ftq_bpu_ready === 1'b1) first_open = 0;
      end

      // After a cancel of the first block: the replay routed against the early lookup, and no
      // decoder redirect in the replay's windows
      if (cancel_open) begin
        if (tb.dut.fetch_ucache_early_take === 1'b1 && !early_after_cancel) begin
          early_after_cancel = 1;
          cancels_routed_early++;
        end
        if (tb.dut.u_ftq.deliver_ftq_redirect_valid === 1'b1
            && window_base(tb.dut.u_ftq.deliver_ftq_redirect.pc) >= window_base(cancel_pc)
            && window_base(tb.dut.u_ftq.deliver_ftq_redirect.pc) <= window_base(cancel_pc) + WINDOW_BYTES) begin
          cancel_decoder_redirects++;
          fail($sformatf("cycle %0d: decoder redirect at %h after the cancel of the first block at %h in cycle %0d",
                         cycle, tb.dut.u_ftq.deliver_ftq_redirect.pc, cancel_pc, cancel_cycle));
        end
        if (cycle > cancel_cycle + WATCH_CYCLES) cancel_open = 0;
      end
    end
  end

  // Way of a BTB set that holds no entry for the window, so that masking it in the replay leaves the
  // prediction as it was
  function automatic int spare_way(kh_ram_registry_pkg::word_t row, logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    for (int way = 0; way < kh_bpu_pkg::BTB_WAYS; way++) begin
      logic [CODE_WIDTH-1:0] code;
      kh_bpu_pkg::btb_entry_t entry;
      code = row[CODE_WIDTH*way+:CODE_WIDTH];
      entry = kh_bpu_pkg::btb_entry_t'(code[SECDED_DATA-1:0]);
      if (!entry.valid || entry.tag != kh_ref_pkg::reference_btb_tag(window_base(pc))) return way;
    end
    return -1;
  endfunction

  // Directed flushes to ring landings, each with a single-bit upset in the landing's BTB set, so that
  // the first block after the restart reads it and is cancelled in P2
  task automatic cancel_events();
    /*verilator no_inline_task*/
    longint unsigned last_flush = 0;
    while (rst_n && !tb.backend.done && error_count == 0) begin
      int oldest;
      @(negedge clk);
      oldest = tb.backend.committed_position;
      if (directed_flush_pending || oldest >= trace.size() || cycle < last_flush + 150 || cycle < 3000) continue;
      if (tb.restart_tests.ring_landing.exists(trace[oldest]) && tb.backend.position > oldest + 2
          && $urandom_range(99, 0) < 50) begin
        logic [PC_WIDTH-1:0] landing = trace[oldest];
        int set = int'(kh_ref_pkg::reference_btb_set(landing, landing));
        kh_ram_registry_pkg::ram_handle ram;
        kh_ram_registry_pkg::word_t row;
        int way;
        ram = kh_ram_registry_pkg::lookup($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", set % BTB_BANKS));
        if (ram == null) begin
          fail("BTB bank missing from the RAM registry");
          return;
        end
        row = ram.peek(set / BTB_BANKS);
        way = spare_way(row, landing);
        directed_flush_cache = 1'b0;
        directed_flush_pending = 1;
        last_flush = cycle;
        if (way < 0) continue;
        row[CODE_WIDTH*way+$urandom_range(CODE_WIDTH - 1, 0)] ^= 1'b1;
        ram.poke(set / BTB_BANKS, row);
        upsets_placed++;
      end
    end
  endtask

  // A single-bit upset in the target's BTB set of every back-end redirect with a target fault, placed
  // in the redirect's cycle, before the first block's lookup
  task automatic fault_cancel_events();
    /*verilator no_inline_task*/
    while (rst_n && !tb.backend.done && error_count == 0) begin
      @(negedge clk);
      if (tb.be_ifu_redirect_valid === 1'b1 && tb.be_ifu_redirect.target_fault != TARGET_FAULT_NONE) begin
        logic [PC_WIDTH-1:0] target = tb.be_ifu_redirect.target;
        int set = int'(kh_ref_pkg::reference_btb_set(target, target));
        kh_ram_registry_pkg::ram_handle ram;
        kh_ram_registry_pkg::word_t row;
        int way;
        ram = kh_ram_registry_pkg::lookup($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", set % BTB_BANKS));
        if (ram == null) begin
          fail("BTB bank missing from the RAM registry");
          return;
        end
        row = ram.peek(set / BTB_BANKS);
        way = spare_way(row, target);
        if (way < 0) continue;
        row[CODE_WIDTH*way+$urandom_range(CODE_WIDTH - 1, 0)] ^= 1'b1;
        ram.poke(set / BTB_BANKS, row);
        upsets_placed++;
      end
    end
  endtask

  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    if (name == "restart_cancel") cancel_events();
    if (name == "restart_cancel_fault") fault_cancel_events();
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      "restart_cancel": begin
        require(first_cancels >= 3, $sformatf("three or more first blocks cancelled in P2 after a back-end restart, saw %0d",
                                              first_cancels));
        require(cancels_routed_early >= 3,
                $sformatf("three or more cancelled first blocks routed against the early lookup, saw %0d",
                          cancels_routed_early));
        require(cancel_decoder_redirects == 0, "no decoder redirect after a cancel of the first block");
      end
      "restart_cancel_fault": begin
        require(fault_cancels >= 3, $sformatf("three or more first blocks with a target fault cancelled in P2, saw %0d",
                                              fault_cancels));
        require(target_fault_seen[TARGET_FAULT_ACCESS] + target_fault_seen[TARGET_FAULT_PAGE] >= fault_cancels,
                "a trap uop at the target after every cancelled block with a target fault");
      end
      "restart_keep14": begin
        require(keep_histogram[KEEP_ENTRIES] + keep_histogram[KEEP_ENTRIES + 1] > 0,
                $sformatf("a mispredict that keeps %0d or more FTQ entries", KEEP_ENTRIES));
        require(keep_first_overrides > 0,
                $sformatf("a first block overridden in P2 after a mispredict that keeps %0d or more entries", KEEP_ENTRIES));
        require(keep_first_waits > 0, "such a first block waiting in P3 for the full FTQ");
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    string histogram = "";
    if (active_test == "") return;
    for (int keep = 0; keep <= FTQ_DEPTH; keep++)
      if (keep_histogram[keep] > 0) histogram = {histogram, $sformatf(" %0d:%0d", keep, keep_histogram[keep])};
    $display("restart review: %0d back-end restarts, entries kept (count by entries):%s", backend_restarts, histogram);
    $display("restart review: %0d upsets placed, %0d first blocks cancelled in P2 (%0d with a target fault), %0d of them routed against the early lookup, %0d decoder redirects after them",
             upsets_placed, first_cancels, fault_cancels, cancels_routed_early, cancel_decoder_redirects);
    $display("restart review: %0d first blocks overridden in P2, %0d after a mispredict that keeps %0d or more entries, %0d cycles such a refill waited for the FTQ",
             first_overrides, keep_first_overrides, KEEP_ENTRIES, keep_first_waits);
  endfunction

endmodule
