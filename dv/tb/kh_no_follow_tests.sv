// Two stale lines behind straddlers in one loop

module kh_no_follow_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] NO_FOLLOW_BASE = 40'h00_800E_0000;
  localparam int unsigned WARM_PASSES = 10;
  localparam int unsigned SETTLE_PASSES = 4;
  localparam int unsigned MEASURED_PASSES = 50;
  localparam int unsigned SHARE_PASSES = 20;
  localparam int unsigned SPARE_PASSES = 4;
  localparam int unsigned READ_LIMIT = 2;
  localparam int unsigned SHARE_TARGET = 85;
  localparam int unsigned DRAW_ATTEMPTS = 1000;

  string active_test;

  // Layout
  logic [PC_WIDTH-1:0] loop_pcs[$];
  logic [PC_WIDTH-1:0] loop_start;
  logic [PC_WIDTH-1:0] straddle_pc[2];
  logic [PC_WIDTH-1:0] stale_pc[2];
  logic [PC_WIDTH-1:0] cleared_pc[2];
  int pass_start[$];

  // Figures
  bit measured;
  bit stale_before[2];
  bit stale_after[2];
  bit cleared[2];
  int unsigned reads_at_clear[2];
  int unsigned reads_settled[2];
  int unsigned reads_last[2];
  longint unsigned decode_first, cache_first, decode_last, cache_last;
  longint unsigned cycle, cycle_first, cycle_last;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"no_follow_two_stale"};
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

  // Full-size plain instruction whose upper half is a plain compressed instruction of its own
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

  // Plain instructions, the compressed ones at random places
  function automatic logic [PC_WIDTH-1:0] emit_mix(logic [PC_WIDTH-1:0] pc, int count, int short_count);
    /*verilator no_inline_task*/
    bit sizes[$];
    for (int i = 0; i < count; i++) sizes.push_back(i < short_count);
    for (int i = count - 1; i > 0; i--) begin
      int j = pick(0, i);
      bit held = sizes[i];
      sizes[i] = sizes[j];
      sizes[j] = held;
    end
    foreach (sizes[i]) pc = emit(pc, sizes[i]);
    return pc;
  endfunction

  function automatic void check_window(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] expected, string what);
    /*verilator no_inline_task*/
    if (pc != expected) fail($sformatf("layout: %s ends at %h, expected %h", what, pc, expected));
  endfunction

  // Windows L and D of full-size code, A and E with one compressed and then a straddler, B and C
  // entered at halfword 1 behind them with one compressed, and a last window with the back edge, in
  // the order L A B D E C. Both straddlers carry a plain compressed instruction in their upper
  // half. The entry jumps to C's base, runs to the back edge, falls through it once to a jump to
  // B's base and runs on to the loop, so the decode path fills lines at halfword 0 of B and of C,
  // where the loop itself never starts.
  function automatic void two_stale_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] entry_pc = NO_FOLLOW_BASE;
    logic [PC_WIDTH-1:0] window_b, window_c, pc, back_edge, jump_pc;
    logic [PC_WIDTH-1:0] entry[$];
    int first_after[2];

    loop_start = NO_FOLLOW_BASE + 32'h100;
    window_b = loop_start + 2 * WINDOW_BYTES;
    window_c = loop_start + 5 * WINDOW_BYTES;

    // Lay out L, then A and B, then D, then E and C, then the last window
    pc = emit_mix(loop_start, 8, 0);
    check_window(pc, loop_start + WINDOW_BYTES, "window L");
    for (int index = 0; index < 2; index++) begin
      logic [PC_WIDTH-1:0] stale = index == 0 ? window_b : window_c;
      int first = loop_pcs.size();
      pc = emit_mix(pc, 8, 1);
      cleared_pc[index] = loop_pcs[first + 6];
      straddle_pc[index] = pc;
      pc = emit_overlapping(pc);
      check_window(pc, stale + 2, $sformatf("window %s and its straddler", index == 0 ? "A" : "E"));
      first_after[index] = loop_pcs.size();
      pc = emit_mix(pc, 8, 1);
      check_window(pc, stale + WINDOW_BYTES, index == 0 ? "window B" : "window C");
      stale_pc[index] = stale;
      if (index == 0) begin
        pc = emit_mix(pc, 8, 0);
        check_window(pc, window_c - WINDOW_BYTES, "window D");
      end
    end
    pc = emit_mix(pc, 7, 0);
    back_edge = pc;
    add_slot(back_edge, enc_b(int'(loop_start - back_edge), 0, 10, 1), SLOT_PLAIN);
    loop_pcs.push_back(back_edge);
    jump_pc = back_edge + 4;
    add_slot(jump_pc, enc_j(int'(window_b - jump_pc), 0), SLOT_PLAIN);
    add_slot(entry_pc, enc_j(int'(window_c - entry_pc), 0), SLOT_PLAIN);

    // Enter at C's base, fall through the back edge once, then enter at B's base
    entry.push_back(entry_pc);
    entry.push_back(window_c);
    for (int i = first_after[1]; i < loop_pcs.size(); i++) entry.push_back(loop_pcs[i]);
    entry.push_back(jump_pc);
    entry.push_back(window_b);
    for (int i = first_after[0]; i < loop_pcs.size(); i++) entry.push_back(loop_pcs[i]);

    region_low = NO_FOLLOW_BASE;
    region_high = jump_pc + 4;
    trace.delete();
    flush_after.delete();
    pass_start.delete();
    foreach (entry[i]) trace.push_back(entry[i]);
    for (int pass = 0; pass < WARM_PASSES + MEASURED_PASSES + SPARE_PASSES; pass++) begin
      pass_start.push_back(trace.size());
      foreach (loop_pcs[i]) trace.push_back(loop_pcs[i]);
    end
    $display("program: loop %h to %h, %0d instructions, straddlers at %h and %h, lines at %h and %h from the entry, lines at %h and %h to clear",
             loop_start, back_edge + 4, loop_pcs.size(), straddle_pc[0], straddle_pc[1], stale_pc[0], stale_pc[1],
             cleared_pc[0], cleared_pc[1]);
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    loop_pcs.delete();
    two_stale_program();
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

  // L1I reads of the window that holds a straddler
  function automatic int unsigned reads_now(int index);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] pa = pa_of(window_base(straddle_pc[index]));
    return window_reads.exists(pa) ? window_reads[pa] : 0;
  endfunction

  task automatic wait_pass(int pass);
    /*verilator no_inline_task*/
    while (running() && tb.backend.position < pass_start[pass]) @(posedge clk);
  endtask

  function automatic bit line_present(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    int set, way;
    return tb.probe.find_line(pc, set, way);
  endfunction

  // Clear both valid flops of a line between two edges
  // This task and its callers stay inlined, because Verilator refuses the probe's blocking write
  // of the valid flops across a function call (BLKANDNBLK)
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
    int last_pass = WARM_PASSES + MEASURED_PASSES;

    // Run the warm-up, then clear a line in each window that holds a straddler
    wait_pass(WARM_PASSES);
    if (!running()) return;
    foreach (stale_pc[i]) stale_before[i] = line_present(stale_pc[i]);
    foreach (cleared_pc[i]) begin
      clear_line(cleared_pc[i]);
      cleared[i] = !line_present(cleared_pc[i]);
      reads_at_clear[i] = reads_now(i);
    end
    $display("progress: pass %0d at cycle %0d, lines at %h %s and at %h %s", WARM_PASSES, cycle, stale_pc[0],
             stale_before[0] ? "present" : "absent", stale_pc[1], stale_before[1] ? "present" : "absent");

    // Count reads from the settled pass on and the share over the last passes
    wait_pass(WARM_PASSES + SETTLE_PASSES);
    foreach (reads_settled[i]) reads_settled[i] = reads_now(i);
    wait_pass(last_pass - SHARE_PASSES);
    decode_first = tb.probe.decode_count;
    cache_first = tb.probe.cache_count;
    cycle_first = cycle;
    wait_pass(last_pass);
    if (!running()) return;
    decode_last = tb.probe.decode_count;
    cache_last = tb.probe.cache_count;
    cycle_last = cycle;
    foreach (reads_last[i]) reads_last[i] = reads_now(i);
    foreach (stale_pc[i]) stale_after[i] = line_present(stale_pc[i]);
    measured = 1;
    $display("progress: pass %0d at cycle %0d, %0d decode and %0d cache uops over the last %0d passes, %0d and %0d L1I reads of the straddler windows since pass %0d",
             last_pass, cycle, decode_last - decode_first, cache_last - cache_first, SHARE_PASSES,
             reads_last[0] - reads_settled[0], reads_last[1] - reads_settled[1], WARM_PASSES + SETTLE_PASSES);
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    run_test();
  endtask

  function automatic real share();
    /*verilator no_inline_task*/
    longint unsigned total = decode_last - decode_first + cache_last - cache_first;
    return total > 0 ? 100.0 * real'(cache_last - cache_first) / real'(total) : 0.0;
  endfunction

  function automatic real per_pass(int index);
    /*verilator no_inline_task*/
    return real'(reads_last[index] - reads_settled[index]) / real'(MEASURED_PASSES - SETTLE_PASSES);
  endfunction

  // Stimulus first, the read and share figures last
  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    longint unsigned total;
    if (!is_test(name)) return;
    require(measured, $sformatf("%0d passes measured", WARM_PASSES + MEASURED_PASSES));
    if (!measured) return;
    foreach (stale_pc[i]) begin
      require(stale_before[i], $sformatf("a valid line tagged %h, halfword 0, after the warm-up", stale_pc[i]));
      require(cleared[i], $sformatf("the line at %h cleared after the warm-up", cleared_pc[i]));
    end
    require(reads_last[0] - reads_settled[0] <= READ_LIMIT && reads_last[1] - reads_settled[1] <= READ_LIMIT,
            $sformatf("%0d and %0d L1I reads of the windows that hold the straddlers at %h and %h in passes %0d to %0d, at most %0d each",
                      reads_last[0] - reads_settled[0], reads_last[1] - reads_settled[1], straddle_pc[0],
                      straddle_pc[1], WARM_PASSES + SETTLE_PASSES, WARM_PASSES + MEASURED_PASSES, READ_LIMIT));
    total = decode_last - decode_first + cache_last - cache_first;
    require(total > 0 && 100 * (cache_last - cache_first) >= SHARE_TARGET * total,
            $sformatf("cache share %.1f%% over the last %0d passes, at least %0d%% required", share(), SHARE_PASSES,
                      SHARE_TARGET));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "" || !measured) return;
    $display("no follow %s: cache share %.1f%% over the last %0d passes (%0d decode, %0d cache uops in %0d cycles)",
             active_test, share(), SHARE_PASSES, decode_last - decode_first, cache_last - cache_first,
             cycle_last - cycle_first);
    foreach (straddle_pc[i])
      $display("no follow %s: window %h with the straddler at %h: %0d L1I reads in passes %0d to %0d (%.2f a pass), %0d from pass %0d",
               active_test, window_base(straddle_pc[i]), straddle_pc[i], reads_last[i] - reads_settled[i],
               WARM_PASSES + SETTLE_PASSES, WARM_PASSES + MEASURED_PASSES, per_pass(i),
               reads_last[i] - reads_at_clear[i], WARM_PASSES);
    $display("no follow %s: lines at %h and %h %s and %s after the warm-up, %s and %s at the end", active_test,
             stale_pc[0], stale_pc[1], stale_before[0] ? "present" : "absent", stale_before[1] ? "present" : "absent",
             stale_after[0] ? "present" : "absent", stale_after[1] ? "present" : "absent");
  endfunction

endmodule
