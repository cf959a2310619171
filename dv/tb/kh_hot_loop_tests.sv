// Hot loop served from the micro-op cache

module kh_hot_loop_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              redirect_valid,
    input backend_redirect_t redirect
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] LOOP_BASE = 40'h00_8000_0000;
  localparam int unsigned BODY_COUNT = 100;
  localparam int unsigned BODY_BYTES = 384;
  localparam int unsigned COMPRESSED_COUNT = (4 * BODY_COUNT - BODY_BYTES) / 2;
  localparam int unsigned LOOP_WINDOWS = BODY_BYTES / WINDOW_BYTES + 1;
  localparam int unsigned WINDOW_LIMIT = 9;
  localparam int unsigned LAYOUT_ATTEMPTS = 1000;
  localparam int unsigned TRIP_COUNT = 5000;
  localparam int unsigned FIRST_PASSES = 5100;
  localparam int unsigned FLUSH_PASSES = 330;
  localparam int unsigned FLUSHES = 3;
  localparam int unsigned COMMIT_LOW = 2;
  localparam int unsigned COMMIT_HIGH = 8;
  localparam int unsigned WARM_UP_CYCLES = 2000;
  localparam int unsigned MEASURE_CYCLES = 3000;
  localparam int unsigned SHARE_PERCENT = 85;
  localparam int unsigned FLUSH_WAIT_CYCLES = 1_000_000;

  typedef struct {
    string           name;
    longint unsigned decode_uops;
    longint unsigned cache_uops;
    longint unsigned committed;
    longint unsigned first_cycle;
  } window_t;

  string active_test;
  logic [PC_WIDTH-1:0] body_pc[BODY_COUNT];
  logic [PC_WIDTH-1:0] branch_pc;
  logic [PC_WIDTH-1:0] jump_pc;
  int unsigned compressed_count;
  int unsigned most_in_window;
  int unsigned branch_fall_throughs;
  window_t windows[$];

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"hot_loop_100"};
  endfunction

  // Fixed port latencies, rename always ready and no background traffic
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    itlb_min_latency = 2;
    itlb_max_latency = 2;
    itlb_ready_percent = 100;
    l1i_min_latency = 3;
    l1i_max_latency = 3;
    l1i_ready_percent = 100;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    commit_latency = COMMIT_HIGH;
    mispredict_max_delay = 4;
    flush_permille = 0;
    flush_pair_permille = 0;
    target_fault_permille = 0;
    evict_percent = 0;
    apb_permille = 0;
    safe_pin_permille = 0;
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    loop_program();
    return 1;
  endfunction

  // Straight-line instruction that the reference decodes without a trap, a transfer or a
  // serializing kind, since the back end would answer those with a flush
  function automatic bit plain(logic [PC_WIDTH-1:0] pc, logic [31:0] bits);
    /*verilator no_inline_task*/
    uop_t decoded = kh_ref_pkg::decode(pc, bits);
    return !decoded.trap && decoded.cfi == CFI_NONE
           && !(decoded.op inside {OP_FENCE_I, OP_CSR, OP_SYSTEM, OP_TRAP});
  endfunction

  function automatic logic [31:0] draw_plain(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    inst_class_e classes[15] = '{CLASS_OP, CLASS_OP_IMM, CLASS_OP_32, CLASS_OP_IMM_32, CLASS_LUI,
                               CLASS_AUIPC, CLASS_LOAD, CLASS_STORE, CLASS_MULDIV, CLASS_AMO,
                               CLASS_FENCE, CLASS_FP_LOAD, CLASS_FP_STORE, CLASS_FP_FMA, CLASS_FP_OP};
    for (int attempt = 0; attempt < 100; attempt++) begin
      logic [31:0] bits;
      bits = compressed ? {16'h0, rand_inst16(pick(0, 2))} : rand_inst32(classes[pick(0, $size(classes) - 1)]);
      if (plain(pc, bits)) return bits;
    end
    fail($sformatf("no plain %s instruction drawn for %h", compressed ? "compressed" : "full-size", pc));
    return 32'h0000_0013;
  endfunction

  // Lengths of the loop body: the compressed slots are drawn until no window holds more than
  // WINDOW_LIMIT instruction starts
  function automatic bit draw_lengths(output bit compressed[BODY_COUNT]);
    /*verilator no_inline_task*/
    for (int attempt = 0; attempt < LAYOUT_ATTEMPTS; attempt++) begin
      int order[BODY_COUNT];
      int starts[BODY_BYTES / WINDOW_BYTES];
      int offset = 0;
      bit fits = 1;

      // Pick the compressed slots
      foreach (order[i]) order[i] = i;
      for (int i = BODY_COUNT - 1; i > 0; i--) begin
        int j = pick(0, i);
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      foreach (compressed[i]) compressed[i] = 0;
      for (int i = 0; i < COMPRESSED_COUNT; i++) compressed[order[i]] = 1;

      // Count the starts in each window
      foreach (starts[w]) starts[w] = 0;
      foreach (compressed[i]) begin
        starts[offset / WINDOW_BYTES]++;
        offset += compressed[i] ? 2 : 4;
      end
      foreach (starts[w]) if (starts[w] > WINDOW_LIMIT) fits = 0;
      if (fits) return 1;
    end
    return 0;
  endfunction

  // Loop body, backward branch and jump back, then the committed path: the branch falls through on
  // every TRIP_COUNT-th pass counted from reset, and every phase but the last ends at a drawn
  // instruction of its last pass with a flush to the loop entry
  function automatic void loop_program();
    /*verilator no_inline_task*/
    bit compressed[BODY_COUNT];
    logic [PC_WIDTH-1:0] pc = LOOP_BASE;
    int starts[BODY_BYTES / WINDOW_BYTES];
    int unsigned passes = 0;
    uop_t decoded;
    string compressed_list = "";
    string count_list = "";

    // Body
    if (!draw_lengths(compressed)) begin
      fail($sformatf("no layout of %0d compressed instructions in %0d found with at most %0d a window",
                     COMPRESSED_COUNT, BODY_COUNT, WINDOW_LIMIT));
      return;
    end
    foreach (starts[w]) starts[w] = 0;
    for (int i = 0; i < BODY_COUNT; i++) begin
      body_pc[i] = pc;
      add_slot(pc, draw_plain(pc, compressed[i]), SLOT_PLAIN);
      starts[(pc - LOOP_BASE) / WINDOW_BYTES]++;
      if (compressed[i]) begin
        compressed_count++;
        compressed_list = {compressed_list, $sformatf(" %h", pc[11:0])};
      end
      pc += compressed[i] ? 2 : 4;
    end
    foreach (starts[w]) begin
      if (starts[w] > most_in_window) most_in_window = starts[w];
      count_list = {count_list, $sformatf(" %0d", starts[w])};
    end

    // Branch and jump
    branch_pc = LOOP_BASE + BODY_BYTES;
    jump_pc = branch_pc + 4;
    if (pc != branch_pc) fail($sformatf("loop body ends at %h, expected %h", pc, branch_pc));
    add_slot(branch_pc, enc_b(int'(LOOP_BASE - branch_pc), 0, 10, 1), SLOT_PLAIN);
    add_slot(jump_pc, enc_j(int'(LOOP_BASE - jump_pc), 0), SLOT_PLAIN);
    decoded = kh_ref_pkg::decode(branch_pc, bits_at(branch_pc));
    if (decoded.cfi != CFI_BRANCH) fail($sformatf("loop branch at %h decodes as %s", branch_pc, decoded.cfi.name()));
    decoded = kh_ref_pkg::decode(jump_pc, bits_at(jump_pc));
    if (decoded.cfi != CFI_JUMP) fail($sformatf("loop jump at %h decodes as %s", jump_pc, decoded.cfi.name()));
    region_low = LOOP_BASE;
    region_high = jump_pc + 4;

    // Committed path
    trace.delete();
    flush_after.delete();
    for (int phase = 0; phase <= FLUSHES; phase++) begin
      int unsigned count = phase == 0 ? FIRST_PASSES : FLUSH_PASSES;
      for (int pass = 0; pass < count; pass++) begin
        if (phase < FLUSHES && pass == count - 1) begin
          int cut = pick(0, BODY_COUNT - 1);
          for (int i = 0; i <= cut; i++) trace.push_back(body_pc[i]);
          flush_after[trace.size() - 1] = 1;
          $display("program: phase %0d ends after %0d passes and the instruction at %h, then a flush to %h with cache_flush",
                   phase, count - 1, body_pc[cut], LOOP_BASE);
          break;
        end
        passes++;
        foreach (body_pc[i]) trace.push_back(body_pc[i]);
        trace.push_back(branch_pc);
        if (passes % TRIP_COUNT == 0) begin
          trace.push_back(jump_pc);
          branch_fall_throughs++;
        end
      end
    end
    $display("program: %0d instructions from %h, %0d compressed, at most %0d in a window, branch at %h, jump at %h",
             BODY_COUNT, LOOP_BASE, compressed_count, most_in_window, branch_pc, jump_pc);
    $display("program: compressed instructions at offsets%s, instructions in each window%s", compressed_list,
             count_list);
    $display("program: %0d passes, the branch falling through %0d times", passes, branch_fall_throughs);
  endfunction

  // Cycles since reset and the flushes to the loop entry
  longint unsigned cycle;
  int unsigned loop_flushes;
  int unsigned other_redirects;
  longint unsigned flush_cycle[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle = 0;
    end else if (active_test != "") begin
      cycle++;
      commit_latency = $urandom_range(COMMIT_HIGH, COMMIT_LOW);
      if (redirect_valid) begin
        if (redirect.kind == REDIRECT_FLUSH && redirect.cache_flush && redirect.target == LOOP_BASE) begin
          loop_flushes++;
          flush_cycle.push_back(cycle);
          $display("progress: cycle %0d flush to %h with cache_flush, %0d uops committed", cycle, LOOP_BASE,
                   committed_uops);
        end else begin
          other_redirects++;
        end
      end
    end
  end

  task automatic wait_until(longint unsigned target_cycle);
    /*verilator no_inline_task*/
    while (cycle < target_cycle) @(posedge clk);
  endtask

  function automatic int unsigned reads_of(int window);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] pa = pa_of(LOOP_BASE + window * WINDOW_BYTES);
    return window_reads.exists(pa) ? window_reads[pa] : 0;
  endfunction

  task automatic read_counters(output logic [31:0] decode_uops, output logic [31:0] cache_uops);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of("DECODE_UOPS"), decode_uops);
    tb.apb.read_data(offset_of("CACHE_UOPS"), cache_uops);
  endtask

  function automatic real share(window_t window);
    /*verilator no_inline_task*/
    longint unsigned total = window.decode_uops + window.cache_uops;
    return total > 0 ? 100.0 * real'(window.cache_uops) / real'(total) : 0.0;
  endfunction

  // Counters over a window that starts WARM_UP_CYCLES after reset or after a flush to the loop entry
  task automatic measure(string name, longint unsigned start);
    /*verilator no_inline_task*/
    logic [31:0] decode_first, cache_first, decode_last, cache_last;
    longint unsigned committed_first;
    int unsigned flushes_before;
    int unsigned reads_first[LOOP_WINDOWS];
    string read_list = "";
    window_t window;

    wait_until(start + WARM_UP_CYCLES);
    flushes_before = loop_flushes;
    window.first_cycle = cycle;
    committed_first = committed_uops;
    foreach (reads_first[w]) reads_first[w] = reads_of(w);
    read_counters(decode_first, cache_first);
    wait_until(start + WARM_UP_CYCLES + MEASURE_CYCLES);
    read_counters(decode_last, cache_last);
    foreach (reads_first[w]) read_list = {read_list, $sformatf(" %0d", reads_of(w) - reads_first[w])};

    window.name = name;
    window.decode_uops = 32'(decode_last - decode_first);
    window.cache_uops = 32'(cache_last - cache_first);
    window.committed = committed_uops - committed_first;
    if (loop_flushes != flushes_before)
      fail($sformatf("%s: a flush to the loop entry fell into the measuring window", name));
    if (tb.backend.done) fail($sformatf("%s: the committed path ended before the measuring window did", name));
    windows.push_back(window);
    $display("measure: %s, cycles %0d to %0d: DECODE_UOPS +%0d, CACHE_UOPS +%0d, %.1f %% from the micro-op cache, %.2f uops a cycle into delivery, %.2f committed",
             name, window.first_cycle, window.first_cycle + MEASURE_CYCLES, window.decode_uops, window.cache_uops,
             share(window), real'(window.decode_uops + window.cache_uops) / real'(MEASURE_CYCLES),
             real'(window.committed) / real'(MEASURE_CYCLES));
    $display("measure: %s, L1I reads of the loop's %0d windows from %h:%s", name, LOOP_WINDOWS, LOOP_BASE, read_list);
  endtask

  task automatic hot_loop_test();
    /*verilator no_inline_task*/
    measure("after reset", 0);
    for (int flush = 1; flush <= FLUSHES && error_count == 0; flush++) begin
      longint unsigned waited = cycle;
      while (loop_flushes < flush && cycle - waited < FLUSH_WAIT_CYCLES && !tb.backend.done && error_count == 0)
        @(posedge clk);
      if (loop_flushes < flush) begin
        fail($sformatf("flush %0d to the loop entry not seen within %0d cycles", flush, FLUSH_WAIT_CYCLES));
        return;
      end
      measure($sformatf("after flush %0d", flush), flush_cycle[flush - 1]);
    end
  endtask

  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    hot_loop_test();
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(compressed_count == COMPRESSED_COUNT && most_in_window <= WINDOW_LIMIT,
            $sformatf("loop body of %0d compressed instructions and at most %0d a window", COMPRESSED_COUNT,
                      WINDOW_LIMIT));
    require(branch_fall_throughs > 0, "the loop branch falls through and the jump runs");
    require(loop_flushes == FLUSHES, $sformatf("%0d flushes to the loop entry, saw %0d", FLUSHES, loop_flushes));
    require(windows.size() == FLUSHES + 1, $sformatf("%0d measuring windows, measured %0d", FLUSHES + 1, windows.size()));
    foreach (windows[i]) begin
      longint unsigned total = windows[i].decode_uops + windows[i].cache_uops;
      require(total > 0, $sformatf("%s: uops counted in the measuring window", windows[i].name));
      require(100 * windows[i].cache_uops >= SHARE_PERCENT * total,
              $sformatf("%s: %.1f %% of uops from the micro-op cache (%0d of %0d in %0d cycles, %.2f uops a cycle), at least %0d %% required",
                        windows[i].name, share(windows[i]), windows[i].cache_uops, total, MEASURE_CYCLES,
                        real'(total) / real'(MEASURE_CYCLES), SHARE_PERCENT));
    end
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    $display("hot loop: %0d flushes to the loop entry, %0d other redirects, %0d windows measured",
             loop_flushes, other_redirects, windows.size());
    foreach (windows[i])
      $display("hot loop: %s: %.1f %% from the micro-op cache, %.2f uops a cycle", windows[i].name, share(windows[i]),
               real'(windows[i].decode_uops + windows[i].cache_uops) / real'(MEASURE_CYCLES));
  endfunction

endmodule
