// Redirects into loops held in the micro-op cache

module kh_cached_redirect_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] LOOPS_BASE = 40'h00_8009_0000;
  localparam int unsigned LOOPS = 4;
  localparam int unsigned LOOP_SPACING = 'h400;
  localparam int unsigned BODY_LEAST = 6;
  localparam int unsigned BODY_MOST = 22;
  localparam int unsigned TRIPS_MOST = 12;
  localparam int unsigned NEAR_CYCLES = 8;
  localparam int unsigned HIT_LEAST = 40;
  localparam int unsigned NEAR_HIT_LEAST = 10;
  localparam int unsigned OFFSET_LEAST = 4;
  localparam int unsigned PAIR_LEAST = 5;
  localparam int LATENCY_DECODER = 2;

  string active_test;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name == "redirect_cached";
  endfunction

  // Fast memories, short random mispredict delays, some rename stalls, flush pairs and target
  // faults whose handler returns without cache_flush
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    l1i_max_latency = 2;
    l1i_ready_percent = 100;
    itlb_max_latency = 1;
    itlb_ready_percent = 100;
    rename_stall_percent = 15;
    rename_burst_percent = 10;
    commit_latency = 8;
    mispredict_max_delay = 6;
    flush_pair_permille = 2;
    target_fault_permille = 1;
    trap_cache_flush = 0;
    tb.trace_length = 16000;
    return 1;
  endfunction

  // Landings: each loop's start, two body instructions and the jump after the loop branch
  logic [PC_WIDTH-1:0] loop_start[LOOPS];
  logic [PC_WIDTH-1:0] loop_body[LOOPS][$];
  logic [PC_WIDTH-1:0] loop_branch[LOOPS];
  logic [PC_WIDTH-1:0] loop_jump[LOOPS];
  bit landing[logic [PC_WIDTH-1:0]];

  // Loops at drawn halfword offsets, each ending in a backward branch whose fall-through jumps to
  // the next loop. Each visit runs a drawn number of passes, so the exits and re-entries mispredict.
  function automatic bit build(string name);
    /*verilator no_inline_task*/
    int visit = 0;
    if (!is_test(name)) return 0;
    for (int loop = 0; loop < LOOPS; loop++)
      loop_start[loop] = LOOPS_BASE + LOOP_SPACING * loop + 2 * pick(0, WINDOW_HALFWORDS - 1);
    for (int loop = 0; loop < LOOPS; loop++) begin
      logic [PC_WIDTH-1:0] pc = loop_start[loop];
      int count = pick(BODY_LEAST, BODY_MOST);
      for (int i = 0; i < count; i++) begin
        logic [31:0] bits = tb.hot_loop_tests.draw_plain(pc, chance(50));
        loop_body[loop].push_back(pc);
        add_slot(pc, bits, SLOT_PLAIN);
        pc += (bits[1:0] == 2'b11) ? 4 : 2;
      end
      loop_branch[loop] = pc;
      add_slot(pc, enc_b(int'(loop_start[loop] - pc), 0, 10, 1), SLOT_PLAIN);
      loop_jump[loop] = pc + 4;
      add_slot(loop_jump[loop], enc_j(int'(loop_start[(loop + 1) % LOOPS] - loop_jump[loop]), 0), SLOT_PLAIN);
      landing[loop_start[loop]] = 1;
      landing[loop_jump[loop]] = 1;
      landing[loop_body[loop][count / 3]] = 1;
      landing[loop_body[loop][2 * count / 3]] = 1;
    end
    region_low = LOOPS_BASE;
    region_high = LOOPS_BASE + LOOP_SPACING * LOOPS;

    // Committed path
    trace.delete();
    flush_after.delete();
    while (trace.size() < tb.trace_length) begin
      int loop = visit % LOOPS;
      int trips = pick(1, TRIPS_MOST);
      for (int pass = 0; pass < trips; pass++) begin
        for (int i = 0; i < loop_body[loop].size(); i++) trace.push_back(loop_body[loop][i]);
        trace.push_back(loop_branch[loop]);
      end
      trace.push_back(loop_jump[loop]);
      visit++;
    end
    for (int loop = 0; loop < LOOPS; loop++)
      $display("program: loop %0d from %h, %0d instructions, branch at %h, jump at %h", loop, loop_start[loop],
               loop_body[loop].size(), loop_branch[loop], loop_jump[loop]);
    return 1;
  endfunction

  // Back-end redirects at the port, matched to the latencies of the cycle probe
  typedef struct {
    longint unsigned     cycle;
    longint unsigned     gap;
    bit                  flush;
    bit                  pair;
    logic [PC_WIDTH-1:0] target;
  } redirect_t;

  longint unsigned cycle;
  longint unsigned last_redirect_cycle;
  redirect_t last_redirect;
  int unsigned latencies_seen;
  int unsigned flushes;
  int unsigned flush_hits;
  int unsigned mispredicts;
  int unsigned mispredict_hits;
  int unsigned near_hits;
  int unsigned pairs;
  int unsigned pair_hits;
  int unsigned asked;
  int unsigned hit_offsets[WINDOW_HALFWORDS];
  int hit_low;
  int hit_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
      last_redirect_cycle = 0;
    end else if (active_test != "") begin
      cycle++;
      if (tb.be_ifu_redirect_valid) begin
        redirect_t redirect;
        redirect.cycle = cycle;
        redirect.gap = cycle - last_redirect_cycle;
        redirect.flush = tb.be_ifu_redirect.kind == REDIRECT_FLUSH;
        redirect.pair = redirect.gap == 1 && redirect.flush && last_redirect.flush;
        redirect.target = tb.be_ifu_redirect.target;
        if (redirect.flush) flushes++;
        else mispredicts++;
        if (redirect.pair) pairs++;
        last_redirect = redirect;
        last_redirect_cycle = cycle;
      end
    end
  end

  // A latency closes when rename takes the target's uop, after every newer redirect replaced the
  // older one, so the newest latency belongs to the last redirect
  always @(negedge clk) begin
    if (rst_n && active_test != "" && tb.cycle_probe.latencies.size() > latencies_seen) begin
      int index;
      index = tb.cycle_probe.latencies.size() - 1;
      latencies_seen = tb.cycle_probe.latencies.size();
      if (int'(tb.cycle_probe.latencies[index].kind) != LATENCY_DECODER
          && tb.cycle_probe.latencies[index].target == last_redirect.target
          && tb.cycle_probe.latencies[index].path == PATH_UOP_CACHE) begin
        automatic int cycles = tb.cycle_probe.latencies[index].cycles;
        if (last_redirect.flush) flush_hits++;
        else mispredict_hits++;
        if (last_redirect.gap <= NEAR_CYCLES) near_hits++;
        if (last_redirect.pair) pair_hits++;
        hit_offsets[last_redirect.target[WINDOW_OFFSET_WIDTH-1:1]]++;
        if (flush_hits + mispredict_hits == 1 || cycles < hit_low) hit_low = cycles;
        if (flush_hits + mispredict_hits == 1 || cycles > hit_high) hit_high = cycles;
      end
    end
  end

  // Trace position of the oldest uncommitted uop after the next edge, or -1 when a trap or a flush
  // could commit there first
  function automatic int oldest_after_edge();
    /*verilator no_inline_task*/
    int oldest = tb.backend.committed_position;
    foreach (tb.backend.commit_queue[i]) begin
      if (tb.backend.commit_queue[i].due > tb.backend.cycle + 1 || tb.backend.commit_queue[i].wait_redirect) break;
      if (tb.backend.commit_queue[i].trap || tb.backend.commit_queue[i].flush_after) return -1;
      oldest = tb.backend.commit_queue[i].position + 1;
    end
    return oldest;
  endfunction

  // Flushes to a landing that waits to commit, taken at the next edge, so that the flush restarts
  // there. A near flush follows the last back-end redirect within NEAR_CYCLES, and the others come
  // at least 20 cycles after the last flush asked for. Something must commit between two flushes,
  // or flushes faster than the refill would hold the trace in place.
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    bit near_flush;
    longint unsigned last_ask;
    int committed_at_ask;
    if (!is_test(name)) return;
    near_flush = 0;
    last_ask = 0;
    committed_at_ask = -1;
    while (rst_n && !tb.backend.done && error_count == 0) begin
      int oldest;
      @(negedge clk);
      if (directed_flush_pending || tb.backend.committed_position <= committed_at_ask) continue;
      if (near_flush ? cycle - last_redirect_cycle >= NEAR_CYCLES : cycle < last_ask + 20) continue;
      if (tb.backend.mode != tb.backend.MODE_NORMAL || tb.backend.mispredict_pending) continue;
      oldest = oldest_after_edge();
      if (oldest < 0 || oldest >= trace.size() || tb.backend.position < oldest + (near_flush ? 0 : 3)) continue;
      if (!landing.exists(trace[oldest])) continue;
      directed_flush_cache = 1'b0;
      directed_flush_pending = 1;
      asked++;
      last_ask = cycle;
      committed_at_ask = tb.backend.committed_position;
      near_flush = chance(40);
    end
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    int offsets = 0;
    if (!is_test(name)) return;
    foreach (hit_offsets[i]) if (hit_offsets[i] > 0) offsets++;
    require(flush_hits >= HIT_LEAST,
            $sformatf("%0d flushes whose target came from the micro-op cache, saw %0d", HIT_LEAST, flush_hits));
    require(mispredict_hits >= HIT_LEAST,
            $sformatf("%0d mispredicts whose target came from the micro-op cache, saw %0d", HIT_LEAST, mispredict_hits));
    require(near_hits >= NEAR_HIT_LEAST,
            $sformatf("%0d redirects from the micro-op cache within %0d cycles of the previous one, saw %0d",
                      NEAR_HIT_LEAST, NEAR_CYCLES, near_hits));
    require(offsets >= OFFSET_LEAST,
            $sformatf("targets from the micro-op cache at %0d halfword offsets, saw %0d", OFFSET_LEAST, offsets));
    require(pairs >= PAIR_LEAST, $sformatf("%0d flush pairs, saw %0d", PAIR_LEAST, pairs));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    string offsets = "";
    if (active_test == "") return;
    foreach (hit_offsets[i]) offsets = {offsets, $sformatf(" %0d", hit_offsets[i])};
    $display("cached redirect: %0d directed flushes asked, %0d flushes (%0d with the target from the micro-op cache), %0d mispredicts (%0d), %0d flush pairs (%0d)",
             asked, flushes, flush_hits, mispredicts, mispredict_hits, pairs, pair_hits);
    $display("cached redirect: %0d hits within %0d cycles of the previous redirect, redirect to rename %0d to %0d cycles, hits by target halfword:%s",
             near_hits, NEAR_CYCLES, hit_low, hit_high, offsets);
  endfunction

endmodule
