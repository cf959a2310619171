// Micro-op cache fill and routing cases

module kh_cache_review_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] REVIEW_BASE = 40'h00_800C_0000;
  localparam int unsigned SHARE_TARGET = 85;

  // Stale line at W behind a straddler at W-2
  localparam int unsigned STALE_WARM_PASSES = 10;
  localparam int unsigned STALE_PASSES = 50;
  localparam int unsigned STALE_SETTLE_PASSES = 4;
  localparam int unsigned STALE_SHARE_PASSES = 20;
  localparam int unsigned STALE_READ_LIMIT = 2;

  // Loop C then A with C's second line cleared
  localparam int unsigned LOST_WARM_PASSES = 10;
  localparam int unsigned LOST_PASSES = 20;
  localparam int unsigned LOST_SHARE_PASSES = 10;

  // Window ends that straddle up to the back edge
  localparam int unsigned CHAIN_WARM_PASSES = 20;
  localparam int unsigned CHAIN_PASSES = 30;

  localparam int unsigned SPARE_PASSES = 4;
  localparam int unsigned DRAW_ATTEMPTS = 1000;

  string active_test;

  // Layout
  logic [PC_WIDTH-1:0] loop_pcs[$];
  logic [PC_WIDTH-1:0] loop_start;
  logic [PC_WIDTH-1:0] straddle_pc;
  logic [PC_WIDTH-1:0] cleared_pc;
  logic [PC_WIDTH-1:0] watched_pc;
  logic [PC_WIDTH-1:0] read_window;
  int pass_start[$];
  int warm_passes;
  int measured_passes;
  int share_passes;

  // Figures
  bit cleared;
  bit measured;
  bit watched_line_before;
  bit watched_line_after;
  bit cleared_line_after;
  string entry_lines;
  longint unsigned decode_at_clear, cache_at_clear;
  longint unsigned decode_share_first, cache_share_first, decode_last, cache_last;
  int unsigned reads_settled_first, reads_last, reads_at_clear;
  int unsigned next_reads_settled_first, next_reads_last;
  longint unsigned cycle, cycle_share_first, cycle_last;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"cache_review_u1", "cache_review_u2", "cache_review_u3"};
  endfunction

  // Fixed latencies and a back end that never stalls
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
    commit_latency = 2;
    mispredict_max_delay = 4;
    evict_percent = 0;
    flush_permille = 0;
    flush_pair_permille = 0;
    target_fault_permille = 0;
    apb_permille = 0;
    safe_pin_permille = 0;
    return 1;
  endfunction

  // Instruction that the reference decodes without a trap, a transfer or a serializing kind
  function automatic bit plain(logic [PC_WIDTH-1:0] pc, logic [31:0] bits);
    /*verilator no_inline_task*/
    uop_t decoded = kh_ref_pkg::decode(pc, bits);
    return !decoded.trap && decoded.cfi == CFI_NONE
           && !(decoded.op inside {OP_FENCE_I, OP_CSR, OP_SYSTEM, OP_TRAP});
  endfunction

  function automatic logic [31:0] draw_plain(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    inst_class_e classes[8] = '{CLASS_OP, CLASS_OP_IMM, CLASS_OP_32, CLASS_OP_IMM_32, CLASS_LUI, CLASS_AUIPC,
                                CLASS_LOAD, CLASS_STORE};
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) begin
      logic [31:0] bits;
      bits = compressed ? {16'h0, rand_inst16(pick(0, 2))} : rand_inst32(classes[pick(0, $size(classes) - 1)]);
      if (plain(pc, bits)) return bits;
    end
    fail($sformatf("no plain %s instruction drawn for %h", compressed ? "compressed" : "full-size", pc));
    return 32'h0000_0013;
  endfunction

  function automatic logic [PC_WIDTH-1:0] emit(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    add_slot(pc, draw_plain(pc, compressed), SLOT_PLAIN);
    loop_pcs.push_back(pc);
    return pc + (compressed ? 2 : 4);
  endfunction

  // Full-size plain instruction at pc whose upper half is itself a plain compressed instruction
  function automatic logic [PC_WIDTH-1:0] emit_overlapping(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) begin
      logic [31:0] low = draw_plain(pc, 0);
      logic [31:0] high = draw_plain(pc + 2, 1);
      logic [31:0] bits = {high[15:0], low[15:0]};
      if (plain(pc, bits) && plain(pc + 2, {16'h0, high[15:0]})) begin
        add_slot(pc, bits, SLOT_PLAIN);
        loop_pcs.push_back(pc);
        return pc + 4;
      end
    end
    fail($sformatf("no overlapping straddler drawn for %h", pc));
    return pc + 4;
  endfunction

  // Sizes of count slots with short_count compressed, in random order
  function automatic void shuffle_sizes(int count, int short_count, ref bit sizes[$]);
    /*verilator no_inline_task*/
    sizes.delete();
    for (int i = 0; i < count; i++) sizes.push_back(i < short_count);
    for (int i = count - 1; i > 0; i--) begin
      int j = pick(0, i);
      bit held = sizes[i];
      sizes[i] = sizes[j];
      sizes[j] = held;
    end
  endfunction

  function automatic logic [PC_WIDTH-1:0] emit_mix(logic [PC_WIDTH-1:0] pc, int count, int short_count);
    /*verilator no_inline_task*/
    bit sizes[$];
    shuffle_sizes(count, short_count, sizes);
    foreach (sizes[i]) pc = emit(pc, sizes[i]);
    return pc;
  endfunction

  function automatic void emit_back_edge(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    add_slot(pc, enc_b(int'(loop_start - pc), 0, 10, 1), SLOT_PLAIN);
    loop_pcs.push_back(pc);
  endfunction

  function automatic void check_window(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] expected, string what);
    /*verilator no_inline_task*/
    if (pc != expected) fail($sformatf("layout: %s ends at %h, expected %h", what, pc, expected));
  endfunction

  // Committed path: optional entry instructions, then passes of the loop
  function automatic void loop_trace(logic [PC_WIDTH-1:0] entry[$], int passes);
    /*verilator no_inline_task*/
    trace.delete();
    flush_after.delete();
    pass_start.delete();
    foreach (entry[i]) trace.push_back(entry[i]);
    for (int pass = 0; pass < passes; pass++) begin
      pass_start.push_back(trace.size());
      foreach (loop_pcs[i]) trace.push_back(loop_pcs[i]);
    end
  endfunction

  // Windows L (8 full-size), A = [X,W) with one compressed and a straddler at W-2 whose upper
  // half is a compressed instruction, W (realigned by one compressed) and a last window with the
  // back edge. A jump from the entry to W runs once, so the decode path fills a line tagged W,
  // halfword 0, which the loop itself never starts at.
  function automatic void stale_line_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] entry_pc = REVIEW_BASE;
    logic [PC_WIDTH-1:0] window_x, window_w, pc;
    logic [PC_WIDTH-1:0] entry[$];
    int first_after_w;

    loop_start = REVIEW_BASE + 32'h100;
    window_x = loop_start + WINDOW_BYTES;
    window_w = window_x + WINDOW_BYTES;
    pc = emit_mix(loop_start, 8, 0);
    check_window(pc, window_x, "window L");
    pc = emit_mix(pc, 8, 1);
    cleared_pc = loop_pcs[8 + 6];
    straddle_pc = pc;
    pc = emit_overlapping(pc);
    check_window(pc, window_w + 2, "window A and its straddler");
    first_after_w = loop_pcs.size();
    pc = emit_mix(pc, 8, 1);
    check_window(pc, window_w + WINDOW_BYTES, "window W");
    pc = emit_mix(pc, 7, 0);
    emit_back_edge(pc);

    // Add the entry jump to W and the rest of a pass from W
    add_slot(entry_pc, enc_j(int'(window_w - entry_pc), 0), SLOT_PLAIN);
    entry.push_back(entry_pc);
    entry.push_back(window_w);
    for (int i = first_after_w; i < loop_pcs.size(); i++) entry.push_back(loop_pcs[i]);

    watched_pc = window_w;
    read_window = window_x;
    warm_passes = STALE_WARM_PASSES;
    measured_passes = STALE_PASSES;
    share_passes = STALE_SHARE_PASSES;
    region_low = REVIEW_BASE;
    region_high = pc + 4;
    loop_trace(entry, STALE_WARM_PASSES + STALE_PASSES + SPARE_PASSES);
    $display("program: loop %h to %h, %0d instructions, window A %h with a straddler at %h, line at %h from the entry jump, line at %h to clear",
             loop_start, pc + 4, loop_pcs.size(), window_x, straddle_pc, window_w, cleared_pc);
  endfunction

  // C = [0x100,0x120) of full-size code ends in a jump to 0x124. A = [0x124,0x144) holds seven
  // full-size instructions and a jump back at 0x140. C's second line M starts at 0x118.
  function automatic void lost_place_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] c_start, a_start, pc;
    logic [PC_WIDTH-1:0] entry[$];

    loop_start = REVIEW_BASE + 32'h100;
    c_start = loop_start;
    a_start = REVIEW_BASE + 32'h124;
    pc = emit_mix(c_start, 7, 0);
    add_slot(pc, enc_j(int'(a_start - pc), 0), SLOT_PLAIN);
    loop_pcs.push_back(pc);
    check_window(pc + 4, REVIEW_BASE + 32'h120, "block C");
    add_slot(REVIEW_BASE + 32'h120, draw_plain(REVIEW_BASE + 32'h120, 0), SLOT_PLAIN);
    pc = emit_mix(a_start, 7, 0);
    check_window(pc, REVIEW_BASE + 32'h140, "block A");
    add_slot(pc, enc_j(int'(c_start - pc), 0), SLOT_PLAIN);
    loop_pcs.push_back(pc);

    cleared_pc = REVIEW_BASE + 32'h118;
    watched_pc = REVIEW_BASE + 32'h140;
    read_window = REVIEW_BASE + 32'h100;
    warm_passes = LOST_WARM_PASSES;
    measured_passes = LOST_PASSES;
    share_passes = LOST_SHARE_PASSES;
    region_low = REVIEW_BASE;
    region_high = pc + 4;
    loop_trace(entry, LOST_WARM_PASSES + LOST_PASSES + SPARE_PASSES);
    $display("program: loop C %h then A %h to %h, line M at %h to clear, line at %h kept", c_start, a_start, pc + 4,
             cleared_pc, watched_pc);
  endfunction

  // Window P of full-size code, window B of 14 uops (2 full-size, 11 compressed, then a
  // straddler), three windows entered at halfword 1 that end in a straddler, and a last window with
  // the back edge
  function automatic void straddle_chain_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window_b, pc;
    logic [PC_WIDTH-1:0] entry[$];

    loop_start = REVIEW_BASE + 32'h100;
    window_b = loop_start + WINDOW_BYTES;
    pc = emit_mix(loop_start, 8, 0);
    check_window(pc, window_b, "window P");
    pc = emit_mix(pc, 13, 11);
    straddle_pc = pc;
    pc = emit(pc, 0);
    check_window(pc, window_b + WINDOW_BYTES + 2, "window B and its straddler");
    for (int window = 1; window <= 3; window++) begin
      pc = emit_mix(pc, 9, 4);
      pc = emit(pc, 0);
      check_window(pc, window_b + WINDOW_BYTES * (window + 1) + 2, $sformatf("window B+%0d", window));
    end
    pc = emit_mix(pc, 3, 0);
    emit_back_edge(pc);

    cleared_pc = '0;
    watched_pc = '0;
    read_window = window_b + WINDOW_BYTES;
    warm_passes = CHAIN_WARM_PASSES;
    measured_passes = CHAIN_PASSES;
    share_passes = CHAIN_PASSES;
    region_low = REVIEW_BASE;
    region_high = pc + 4;
    loop_trace(entry, CHAIN_WARM_PASSES + CHAIN_PASSES + SPARE_PASSES);
    $display("program: loop %h to %h, %0d instructions, window B %h of 14 uops with a straddler at %h",
             loop_start, pc + 4, loop_pcs.size(), window_b, straddle_pc);
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    loop_pcs.delete();
    case (name)
      "cache_review_u1": stale_line_program();
      "cache_review_u2": lost_place_program();
      default: straddle_chain_program();
    endcase
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle = 0;
    else cycle++;
  end

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && error_count == 0 && !tb.backend.done;
  endfunction

  function automatic int unsigned reads_now(int window = 0);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] pa = pa_of(read_window + window * WINDOW_BYTES);
    return window_reads.exists(pa) ? window_reads[pa] : 0;
  endfunction

  // Wait until delivery reaches the first instruction of a pass
  task automatic wait_pass(int pass);
    /*verilator no_inline_task*/
    while (running() && tb.backend.position < pass_start[pass]) @(posedge clk);
  endtask

  function automatic bit line_present(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    int set, way;
    return tb.probe.find_line(pc, set, way);
  endfunction

  // Make a line missing by clearing both of its valid flops between two edges
  task automatic clear_line(logic [PC_WIDTH-1:0] pc);
    int set, way;
    @(negedge clk);
    if (!tb.probe.find_line(pc, set, way)) begin
      $display("progress: cycle %0d no valid line at %h to clear", cycle, pc);
      return;
    end
    tb.probe.set_valid_flop(set, way, 0, 0);
    tb.probe.set_valid_flop(set, way, 1, 0);
    $display("progress: cycle %0d cleared the line at %h in set %0d way %0d", cycle, pc, set, way);
  endtask

  task automatic run_test();
    int settle_pass = warm_passes + (active_test == "cache_review_u1" ? STALE_SETTLE_PASSES : 0);
    int last_pass = warm_passes + measured_passes;

    // Run the warm-up, then clear the line
    wait_pass(warm_passes);
    if (!running()) return;
    watched_line_before = watched_pc != '0 && line_present(watched_pc);
    if (cleared_pc != '0) begin
      clear_line(cleared_pc);
      cleared = !line_present(cleared_pc);
    end
    decode_at_clear = tb.probe.decode_count;
    cache_at_clear = tb.probe.cache_count;
    reads_at_clear = reads_now();
    $display("progress: pass %0d at cycle %0d, line at %h %s", warm_passes, cycle, watched_pc,
             watched_line_before ? "present" : "absent");

    // Count reads after the settling passes and the share over the last passes
    wait_pass(settle_pass);
    reads_settled_first = reads_now();
    next_reads_settled_first = reads_now(1);
    wait_pass(last_pass - share_passes);
    decode_share_first = tb.probe.decode_count;
    cache_share_first = tb.probe.cache_count;
    cycle_share_first = cycle;
    wait_pass(last_pass);
    if (!running()) return;
    decode_last = tb.probe.decode_count;
    cache_last = tb.probe.cache_count;
    cycle_last = cycle;
    reads_last = reads_now();
    next_reads_last = reads_now(1);
    watched_line_after = watched_pc != '0 && line_present(watched_pc);
    cleared_line_after = cleared_pc != '0 && line_present(cleared_pc);
    if (active_test == "cache_review_u3")
      for (int window = 1; window <= 3; window++)
        entry_lines = {entry_lines, $sformatf(" %h %s", straddle_pc + WINDOW_BYTES * (window - 1) + 4,
                                              line_present(straddle_pc + WINDOW_BYTES * (window - 1) + 4) ? "present" : "absent")};
    measured = 1;
    $display("progress: pass %0d at cycle %0d, %0d decode and %0d cache uops over the last %0d passes, %0d L1I reads of %h since pass %0d",
             last_pass, cycle, decode_last - decode_share_first, cache_last - cache_share_first, share_passes,
             reads_last - reads_settled_first, read_window, settle_pass);
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    run_test();
  endtask

  function automatic real share();
    /*verilator no_inline_task*/
    longint unsigned decode_uops = decode_last - decode_share_first;
    longint unsigned cache_uops = cache_last - cache_share_first;
    return decode_uops + cache_uops > 0 ? 100.0 * real'(cache_uops) / real'(decode_uops + cache_uops) : 0.0;
  endfunction

  function automatic bit share_met();
    /*verilator no_inline_task*/
    longint unsigned decode_uops = decode_last - decode_share_first;
    longint unsigned cache_uops = cache_last - cache_share_first;
    return decode_uops + cache_uops > 0 && 100 * cache_uops >= SHARE_TARGET * (decode_uops + cache_uops);
  endfunction

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(measured, $sformatf("%0d passes measured", warm_passes + measured_passes));
    if (!measured) return;
    case (name)
      "cache_review_u1": begin
        require(watched_line_before, $sformatf("a valid line tagged %h, halfword 0, after the warm-up", watched_pc));
        require(cleared, $sformatf("the line at %h cleared after the warm-up", cleared_pc));
        require(reads_last - reads_settled_first <= STALE_READ_LIMIT,
                $sformatf("%0d L1I reads of window %h, which holds the straddler at %h, in passes %0d to %0d, at most %0d allowed",
                          reads_last - reads_settled_first, read_window, straddle_pc,
                          warm_passes + STALE_SETTLE_PASSES, warm_passes + measured_passes, STALE_READ_LIMIT));
        require(share_met(), $sformatf("cache share %.1f%% over the last %0d passes, at least %0d%% required", share(),
                                       share_passes, SHARE_TARGET));
      end
      "cache_review_u2": begin
        require(watched_line_before, $sformatf("a valid line at %h after the warm-up", watched_pc));
        require(cleared, $sformatf("line M at %h cleared after the warm-up", cleared_pc));
        require(share_met() || cleared_line_after,
                $sformatf("line M at %h not written within %0d passes and cache share %.1f%% over the last %0d, at least %0d%% required",
                          cleared_pc, measured_passes, share(), share_passes, SHARE_TARGET));
      end
      default:
        require(share_met(), $sformatf("cache share %.1f%% over passes %0d to %0d, at least %0d%% required", share(),
                                       warm_passes, warm_passes + measured_passes, SHARE_TARGET));
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "" || !measured) return;
    $display("cache review %s: cache share %.1f%% over the last %0d passes (%0d decode, %0d cache uops in %0d cycles)",
             active_test, share(), share_passes, decode_last - decode_share_first, cache_last - cache_share_first,
             cycle_last - cycle_share_first);
    $display("cache review %s: L1I reads after pass %0d: %0d of %h and %0d of %h; %0d of %h from pass %0d",
             active_test, warm_passes + (active_test == "cache_review_u1" ? STALE_SETTLE_PASSES : 0),
             reads_last - reads_settled_first, read_window, next_reads_last - next_reads_settled_first,
             read_window + WINDOW_BYTES, reads_last - reads_at_clear, read_window, warm_passes);
    if (entry_lines != "")
      $display("cache review %s: lines at halfword 1 of the windows after B at the end:%s", active_test, entry_lines);
    if (watched_pc != '0)
      $display("cache review %s: line at %h %s after the warm-up and %s at the end, line at %h %s at the end",
               active_test, watched_pc, watched_line_before ? "present" : "absent",
               watched_line_after ? "present" : "absent", cleared_pc, cleared_line_after ? "present" : "absent");
  endfunction

endmodule
