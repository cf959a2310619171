// Restart path tests

module kh_restart_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] RING_BASE = 40'h00_8006_0000;
  localparam logic [PC_WIDTH-1:0] LOOP_BASE = 40'h00_8007_0000;
  localparam int unsigned RING_STAGES = 8;
  localparam int unsigned STAGE_BYTES = 128;
  localparam int unsigned CHAIN_BYTES = 64;
  localparam int unsigned OFFSETS[4] = '{0, 3, 8, 15};
  localparam int unsigned WARM_FLUSHES = 3;
  localparam int unsigned FULL_OFFSET = 10;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"restart_ftq_full", "restart_target_fault", "restart_cached_loop",
                        "restart_rename_stall"};
  endfunction

  bit ring_landing[logic [PC_WIDTH-1:0]];
  logic [PC_WIDTH-1:0] loop_start;

  // Knobs: fast memories, and per test the stall, fault or commit pattern that it needs
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    l1i_max_latency = 1;
    l1i_ready_percent = 100;
    itlb_max_latency = 1;
    itlb_ready_percent = 100;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 4;
    commit_latency = 6;
    tb.trace_length = 12000;
    case (name)
      "restart_ftq_full": commit_latency = 40;
      "restart_target_fault": target_fault_permille = 60;
      "restart_rename_stall": begin
        rename_stall_percent = 20;
        rename_burst_percent = 60;
      end
      default: ;
    endcase
    return 1;
  endfunction

  logic [PC_WIDTH-1:0] landings[RING_STAGES];
  logic [PC_WIDTH-1:0] branches[RING_STAGES];

  // Ring of stages as in the first 8 of the latency test: each lands at one offset and ends in a
  // branch to the next landing, whose fall-through jumps there as well
  function automatic void build_ring(string name);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] jumps[RING_STAGES];
    for (int stage = 0; stage < RING_STAGES; stage++) begin
      landings[stage] = RING_BASE + STAGE_BYTES * stage + 2 * OFFSETS[stage % 4];
      ring_landing[landings[stage]] = 1;
    end
    for (int stage = 0; stage < RING_STAGES; stage++) begin
      logic [PC_WIDTH-1:0] branch, next_landing;
      next_landing = landings[(stage + 1) % RING_STAGES];
      branch = RING_BASE + STAGE_BYTES * stage + 64 + 2 * OFFSETS[(stage + 1) % 4] - 2;
      for (logic [PC_WIDTH-1:0] pc = landings[stage]; pc < branch; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      add_slot(branch, {16'h0, enc_cbranch(1'b0, 0, int'(next_landing - branch))}, SLOT_PLAIN);
      for (logic [PC_WIDTH-1:0] pc = branch + 2; pc < branch + 8; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      branches[stage] = branch;
      jumps[stage] = branch + 8;
    end
    for (int stage = 0; stage < RING_STAGES; stage++)
      add_slot(jumps[stage], enc_j(int'(landings[(stage + 1) % RING_STAGES] - jumps[stage]), 0), SLOT_PLAIN);
    region_low = RING_BASE;
    region_high = RING_BASE + STAGE_BYTES * RING_STAGES;
    walk(landings[0], tb.trace_length, 50);
  endfunction

  // Chain of stages, each falling through into the next one's landing and branching over it to
  // the one after. Every branch of a round takes the round's outcome, taken in three rounds of
  // four. The bimodal counters stay on taken while the tagged tables learn the rounds from the
  // history, so after the mispredict that opens a not-taken round the first block, which is the
  // next stage, is overridden in P2.
  function automatic void build_chain();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] jump;
    int round;
    int stage;
    for (stage = 0; stage <= RING_STAGES; stage++) begin
      landings[stage % RING_STAGES] = RING_BASE + CHAIN_BYTES * stage + 2 * OFFSETS[stage % 4];
    end
    for (stage = 0; stage < RING_STAGES; stage++) begin
      logic [PC_WIDTH-1:0] fall_through;
      fall_through = RING_BASE + CHAIN_BYTES * (stage + 1) + 2 * OFFSETS[(stage + 1) % 4];
      branches[stage] = fall_through - 2;
      for (logic [PC_WIDTH-1:0] pc = landings[stage]; pc < branches[stage]; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      add_slot(branches[stage],
               {16'h0, enc_cbranch(1'b0, 0, int'(landings[(stage + 2) % RING_STAGES] - branches[stage]))},
               SLOT_PLAIN);
    end
    jump = RING_BASE + CHAIN_BYTES * RING_STAGES + 2 * OFFSETS[RING_STAGES % 4];
    add_slot(jump, enc_j(int'(landings[0] - jump), 0), SLOT_PLAIN);
    region_low = RING_BASE;
    region_high = jump + 4;

    trace.delete();
    round = 0;
    stage = 0;
    while (trace.size() < tb.trace_length) begin
      for (logic [PC_WIDTH-1:0] pc = landings[stage]; pc <= branches[stage]; pc += 2) trace.push_back(pc);
      if (round % 4 != 3) begin
        stage += 2;
      end else begin
        stage += 1;
        if (stage == RING_STAGES) trace.push_back(jump);
      end
      if (stage >= RING_STAGES) begin
        stage -= RING_STAGES;
        round++;
      end
    end
  endfunction

  // One-block loop: compressed instructions from halfword 3 and a branch back to the start at
  // halfword 12, taken nearly always. Its fall-through runs into the next window, which jumps
  // back, so that the loop's window holds one transfer alone.
  function automatic void build_loop();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] branch;
    logic [PC_WIDTH-1:0] jump;
    loop_start = LOOP_BASE + 2 * 3;
    branch = LOOP_BASE + 2 * 12;
    jump = LOOP_BASE + 2 * WINDOW_HALFWORDS;
    for (logic [PC_WIDTH-1:0] pc = loop_start; pc < branch; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
    add_slot(branch, {16'h0, enc_cbranch(1'b0, 0, int'(loop_start - branch))}, SLOT_PLAIN);
    for (logic [PC_WIDTH-1:0] pc = branch + 2; pc < jump; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
    add_slot(jump, enc_j(int'(loop_start - jump), 0), SLOT_PLAIN);
    region_low = LOOP_BASE;
    region_high = LOOP_BASE + 64;
    walk(loop_start, tb.trace_length, 97);
  endfunction

  function automatic void build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    if (name == "restart_cached_loop") build_loop();
    else if (name == "restart_ftq_full") build_chain();
    else build_ring(name);
    $display("program: %s, commit latency %0d, target faults %0d per mille, rename stalls %0d%% with bursts %0d%%",
             name, commit_latency, target_fault_permille, rename_stall_percent, rename_burst_percent);
  endfunction

  // Events of the restart path, counted from the unit's ports and a few stage registers
  int unsigned early_routes;
  int unsigned early_hits;
  int unsigned early_taken_hits;
  int unsigned early_drops_held;
  int unsigned stalled_early_routes;
  int unsigned long_stalls;
  int          stall_cycles_q;
  int unsigned stall_blocks_q;
  int unsigned first_block_waits;
  int unsigned refill_overrides;
  int unsigned full_restarts;
  int unsigned fault_redirects;
  int unsigned warm_decoder_redirects;
  int unsigned loop_flushes;

  int   refill_cycles_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      refill_cycles_q <= 0;
      stall_cycles_q <= 0;
      stall_blocks_q <= 0;
    end else begin
      if (tb.dut.fetch_ucache_early_take) early_routes++;
      if (tb.dut.fetch_ucache_early_take && tb.dut.fetch_ucache_result_accept) begin
        early_hits++;
        if (tb.dut.u_fetch.bypass_block.block.end_kind == END_TAKEN) early_taken_hits++;
      end
      // Rename stalls of 20 cycles or more while the FTQ streams blocks to the router, and early
      // routes while rename is stalled
      if (tb.dut.fetch_ucache_early_take && !tb.dut.rename_ifu_ready) stalled_early_routes++;
      if (!tb.dut.rename_ifu_ready) begin
        stall_cycles_q <= stall_cycles_q + 1;
        if (tb.dut.u_fetch.block_valid && tb.dut.fetch_ftq_ready) stall_blocks_q <= stall_blocks_q + 1;
      end else begin
        if (stall_cycles_q >= 20 && stall_blocks_q > 0) long_stalls++;
        stall_cycles_q <= 0;
        stall_blocks_q <= 0;
      end
      if (tb.dut.fetch_ucache_early_drop && tb.dut.u_uop_cache.u_lookup.u2_valid_q
          && tb.dut.u_uop_cache.u_lookup.early_u2_q)
        early_drops_held++;
      if (tb.dut.u_deliver.squash.valid && tb.dut.u_deliver.squash.from_backend) begin
        if (tb.dut.u_ftq.truncate_backend && tb.dut.u_ftq.truncate_offset >= FULL_OFFSET) full_restarts++;
        if (tb.dut.u_ftq.be_ftq_redirect.target_fault != TARGET_FAULT_NONE) fault_redirects++;
      end
      // P2 overrides a block of the refill after a back-end redirect, and a block of the refill
      // waits in P3 for a full FTQ
      if (refill_cycles_q > 0 && tb.dut.u_bpu.override_p2) refill_overrides++;
      if (refill_cycles_q > 0 && tb.dut.u_bpu.valid_p3 && !tb.dut.ftq_bpu_ready) first_block_waits++;
      if (tb.dut.u_deliver.squash.valid && tb.dut.u_deliver.squash.from_backend) refill_cycles_q <= 12;
      else if (refill_cycles_q > 0) refill_cycles_q <= refill_cycles_q - 1;
      // A lane that lost the block's prediction fails the continuity check inside the loop window
      if (loop_flushes > WARM_FLUSHES && tb.dut.u_ftq.deliver_ftq_redirect_valid
          && tb.dut.u_ftq.deliver_ftq_redirect.pc >= LOOP_BASE
          && tb.dut.u_ftq.deliver_ftq_redirect.pc < LOOP_BASE + 2 * WINDOW_HALFWORDS)
        warm_decoder_redirects++;
    end
  end

  // Flushes to a ring landing or to the loop start that waits to commit, so that the target starts
  // a line in the micro-op cache
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    longint unsigned last_flush;
    if (!is_test(name)) return;
    last_flush = 0;
    while (rst_n && !tb.backend.done && error_count == 0) begin
      int oldest;
      bit target;
      @(posedge clk);
      oldest = tb.backend.committed_position;
      if (directed_flush_pending || oldest >= trace.size() || run_cycles < last_flush + 150) continue;
      target = (name == "restart_cached_loop") ? trace[oldest] == loop_start
                                               : ring_landing.exists(trace[oldest]);
      if (target && tb.backend.position > oldest + 2 && $urandom_range(99, 0) < 50) begin
        directed_flush_cache = 1'b0;
        directed_flush_pending = 1;
        last_flush = run_cycles;
        if (name == "restart_cached_loop") loop_flushes++;
      end
    end
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    $display("restart: early routes %0d (hits %0d, of blocks predicted taken %0d, while rename stalls %0d), held early results dropped %0d, rename stalls of 20 cycles or more with blocks streaming %0d, refill blocks waiting for the FTQ %0d cycles, refill overrides in P2 %0d, mispredicts keeping %0d or more entries %0d, with a target fault %0d, loop flushes %0d, decoder redirects in the warm loop's window %0d",
             early_routes, early_hits, early_taken_hits, stalled_early_routes, early_drops_held, long_stalls, first_block_waits, refill_overrides,
             FULL_OFFSET + 1, full_restarts, fault_redirects, loop_flushes, warm_decoder_redirects);
    require(early_hits > 0, "a first block routed against the early lookup");
    case (name)
      "restart_ftq_full": begin
        require(full_restarts > 0, $sformatf("a mispredict that keeps %0d or more FTQ entries", FULL_OFFSET + 1));
        require(first_block_waits > 0, "a refill block that waits for the FTQ");
        require(refill_overrides > 0, "a refill block that P2 overrides");
      end
      "restart_target_fault": require(fault_redirects > 0, "a back-end redirect with a target fault");
      "restart_cached_loop": begin
        require(loop_flushes > WARM_FLUSHES, "flushes into the warm loop");
        require(early_taken_hits > 0, "a loop block predicted taken and routed against the early lookup");
        require(warm_decoder_redirects == 0,
                $sformatf("no decoder redirect inside the warm loop's window, saw %0d", warm_decoder_redirects));
      end
      "restart_rename_stall": begin
        require(long_stalls > 0, "a rename stall of 20 cycles or more while the FTQ streams");
        require(stalled_early_routes > 0, "a first block routed early while rename is stalled");
      end
      default: ;
    endcase
  endfunction

endmodule
