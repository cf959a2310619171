// Loop shapes for the micro-op cache share

module kh_loop_shape_tests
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

  localparam logic [PC_WIDTH-1:0] SHAPE_BASE = 40'h00_8004_0000;
  localparam logic [PC_WIDTH-1:0] ROUND_STRIDE = 40'h2000;
  localparam int unsigned ROUNDS = 4;
  localparam int unsigned WARM_CYCLES = 2000;
  localparam int unsigned MEASURE_CYCLES = 3000;
  localparam int unsigned SHARE_TARGET = 85;
  localparam int unsigned TRACE_MARGIN = 3000;
  localparam int unsigned TRACE_CHUNK = 4000;
  localparam int unsigned CUT_AHEAD = 64;
  localparam int unsigned POLL_CYCLES = 250;
  localparam int unsigned HOT_LIMIT = 40_000;
  localparam int unsigned DETECT_WAIT = 2000;
  localparam int unsigned EXIT_LOW = 20;
  localparam int unsigned EXIT_HIGH = 50;
  localparam int unsigned COMPRESSED_LOOP = 120;
  localparam int unsigned COMPRESSED_SHORT = 72;
  localparam int unsigned NEST_OUTER = 40;
  localparam int unsigned NEST_INNER = 24;
  localparam int unsigned INNER_LOW = 3;
  localparam int unsigned INNER_HIGH = 8;
  localparam int unsigned WIDE_LOOP = 80;
  localparam int unsigned CLEARED_WINDOWS = 7;

  string active_test;
  longint unsigned cycle;
  bit extending;
  bit exits_held;

  // Layout of each round
  logic [PC_WIDTH-1:0] loop_start[ROUNDS];
  logic [PC_WIDTH-1:0] loop_end[ROUNDS];
  logic [PC_WIDTH-1:0] jump_pc[ROUNDS];
  logic [PC_WIDTH-1:0] head_pcs[ROUNDS][$];
  logic [PC_WIDTH-1:0] inner_pcs[ROUNDS][$];
  logic [PC_WIDTH-1:0] tail_pcs[ROUNDS][$];
  int unsigned compressed_count[ROUNDS];
  int unsigned instruction_count[ROUNDS];

  // Committed path being written
  int trace_round;
  int unsigned passes_to_exit;
  int round_first_position[ROUNDS];

  // Upsets
  int unsigned upsets_planned;
  int unsigned upsets_made[ROUNDS];
  int unsigned upsets_detected[ROUNDS];
  int unsigned upsets_in_tags[ROUNDS];

  // Measured windows
  int rounds_measured;
  int unsigned decode_delta[ROUNDS];
  int unsigned cache_delta[ROUNDS];
  longint unsigned window_cycles[ROUNDS];
  longint unsigned committed_in_window[ROUNDS];
  real share[ROUNDS];

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"loop_shape_compressed", "loop_shape_nest", "loop_shape_errors"};
  endfunction

  // Fixed latencies, no backpressure and no random traffic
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
    evict_percent = 0;
    flush_permille = 0;
    flush_pair_permille = 0;
    target_fault_permille = 0;
    apb_permille = 0;
    safe_pin_permille = 0;
    return 1;
  endfunction

  // Plain instruction of a loop body. System, CSR and FENCE.I instructions are left out, because a
  // real back end flushes after them.
  function automatic logic [PC_WIDTH-1:0] emit_body(int round, logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    inst_class_e classes[15] = '{CLASS_OP, CLASS_OP_IMM, CLASS_OP_32, CLASS_OP_IMM_32, CLASS_LUI, CLASS_AUIPC,
                                 CLASS_LOAD, CLASS_STORE, CLASS_MULDIV, CLASS_AMO, CLASS_FENCE, CLASS_FP_LOAD,
                                 CLASS_FP_STORE, CLASS_FP_FMA, CLASS_FP_OP};
    instruction_count[round]++;
    if (compressed) begin
      logic [15:0] half;
      do half = rand_inst16(pick(0, 2)); while (half == 16'h9002);
      add_slot(pc, {16'h0, half}, SLOT_PLAIN);
      compressed_count[round]++;
      return pc + 2;
    end
    add_slot(pc, rand_inst32(classes[pick(0, 14)]), SLOT_PLAIN);
    return pc + 4;
  endfunction

  // Random order of a given number of compressed and full-size slots
  function automatic void shuffle_sizes(int total, int short_count, ref bit sizes[$]);
    /*verilator no_inline_task*/
    sizes.delete();
    for (int i = 0; i < total; i++) sizes.push_back(i < short_count);
    for (int i = total - 1; i > 0; i--) begin
      int j = pick(0, i);
      bit held = sizes[i];
      sizes[i] = sizes[j];
      sizes[j] = held;
    end
  endfunction

  // Backward BNE, counted in the loop's instructions
  function automatic logic [PC_WIDTH-1:0] emit_bne(int round, logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    int rs1 = pick(1, 31);
    int rs2 = (rs1 + pick(1, 30)) % 32;
    add_slot(pc, enc_b(int'(target - pc), rs2, rs1, 1), SLOT_PLAIN);
    instruction_count[round]++;
    return pc + 4;
  endfunction

  // JAL back to the loop start after the closing BNE
  function automatic void close_loop(int round, logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    jump_pc[round] = pc;
    add_slot(pc, enc_j(int'(loop_start[round] - pc), 0), SLOT_PLAIN);
    loop_end[round] = pc + 4;
  endfunction

  // Start of a round's loop: one of the first 24 windows of its region, at any halfword or at the
  // window base
  function automatic logic [PC_WIDTH-1:0] place(int round, bit window_base);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = SHAPE_BASE + ROUND_STRIDE * round + 32 * pick(0, 23);
    return window_base ? window : window + 2 * pick(0, 15);
  endfunction

  // One loop of plain instructions closed by a BNE
  function automatic void single_program(int round, int count, int short_count, bit window_base);
    /*verilator no_inline_task*/
    bit sizes[$];
    logic [PC_WIDTH-1:0] pc;
    loop_start[round] = place(round, window_base);
    pc = loop_start[round];
    shuffle_sizes(count - 1, short_count, sizes);
    foreach (sizes[i]) begin
      head_pcs[round].push_back(pc);
      pc = emit_body(round, pc, sizes[i]);
    end
    head_pcs[round].push_back(pc);
    pc = emit_bne(round, pc, loop_start[round]);
    close_loop(round, pc);
  endfunction

  // Outer loop of NEST_OUTER instructions, NEST_INNER of them in the inner loop
  function automatic void nest_program(int round, int compressed_percent);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc, inner_start;
    int head_count = pick(4, 10);
    int tail_count = NEST_OUTER - NEST_INNER - head_count;
    loop_start[round] = place(round, 0);
    pc = loop_start[round];
    for (int i = 0; i < head_count; i++) begin
      head_pcs[round].push_back(pc);
      pc = emit_body(round, pc, chance(compressed_percent));
    end
    inner_start = pc;
    for (int i = 0; i < NEST_INNER - 1; i++) begin
      inner_pcs[round].push_back(pc);
      pc = emit_body(round, pc, chance(compressed_percent));
    end
    inner_pcs[round].push_back(pc);
    pc = emit_bne(round, pc, inner_start);
    for (int i = 0; i < tail_count - 1; i++) begin
      tail_pcs[round].push_back(pc);
      pc = emit_body(round, pc, chance(compressed_percent));
    end
    tail_pcs[round].push_back(pc);
    pc = emit_bne(round, pc, loop_start[round]);
    close_loop(round, pc);
  endfunction

  // Passes of the current round's loop, each ending back at its start
  function automatic void append_trace(int least);
    /*verilator no_inline_task*/
    int target = trace.size() + least;
    int round = trace_round;
    while (trace.size() < target) begin
      for (int i = 0; i < head_pcs[round].size(); i++) trace.push_back(head_pcs[round][i]);
      if (inner_pcs[round].size() > 0) begin
        int passes = pick(INNER_LOW, INNER_HIGH);
        for (int pass = 0; pass < passes; pass++) for (int i = 0; i < inner_pcs[round].size(); i++) trace.push_back(inner_pcs[round][i]);
      end
      for (int i = 0; i < tail_pcs[round].size(); i++) trace.push_back(tail_pcs[round][i]);
      if (passes_to_exit > 0) passes_to_exit--;
      else if (!exits_held) begin
        trace.push_back(jump_pc[round]);
        passes_to_exit = pick(EXIT_LOW, EXIT_HIGH);
      end
    end
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    upsets_planned = name == "loop_shape_errors" ? CLEARED_WINDOWS + 1 : 0;
    for (int round = 0; round < ROUNDS; round++) begin
      case (name)
        "loop_shape_compressed": single_program(round, COMPRESSED_LOOP, COMPRESSED_SHORT, 0);
        "loop_shape_nest": nest_program(round, pick(20, 60));
        default: single_program(round, WIDE_LOOP, 0, 1);
      endcase
      $display("progress: round %0d loop at %h to %h, %0d instructions (%0d compressed)%s", round, loop_start[round],
               loop_end[round], instruction_count[round], compressed_count[round],
               inner_pcs[round].size() > 0 ? $sformatf(", inner loop of %0d from %h", inner_pcs[round].size(),
                                                       inner_pcs[round][0]) : "");
    end
    region_low = SHAPE_BASE;
    region_high = SHAPE_BASE + ROUND_STRIDE * ROUNDS;
    trace.delete();
    trace_round = 0;
    round_first_position[0] = 0;
    passes_to_exit = pick(EXIT_LOW, EXIT_HIGH);
    append_trace(TRACE_CHUNK);
    return 1;
  endfunction

  // Commit 2 to 8 cycles after delivery, and a trace that outlasts the measurement
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle = 0;
    else begin
      cycle++;
      if (active_test != "") commit_latency = $urandom_range(8, 2);
      if (extending && tb.backend.position + TRACE_MARGIN >= trace.size()) append_trace(TRACE_CHUNK);
    end
  end

  // End the trace a little ahead of delivery, and go on with the next round's loop after a flush
  // with cache_flush, as after a trap handler
  function automatic void next_round();
    /*verilator no_inline_task*/
    int cut = tb.backend.position + CUT_AHEAD;
    while (trace.size() > cut + 1) void'(trace.pop_back());
    flush_after[trace.size() - 1] = 1;
    trace_round++;
    round_first_position[trace_round] = trace.size();
    exits_held = 0;
    passes_to_exit = pick(EXIT_LOW, EXIT_HIGH);
    append_trace(TRACE_CHUNK);
  endfunction

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && error_count == 0;
  endfunction

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) if (running()) @(posedge clk);
  endtask

  // Both uop counters, read over APB in the same order every time
  task automatic read_counters(output logic [31:0] decode_count, output logic [31:0] cache_count);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of("DECODE_UOPS"), decode_count);
    tb.apb.read_data(offset_of("CACHE_UOPS"), cache_count);
  endtask

  // Wait until the counters show the loop coming from the micro-op cache
  task automatic wait_hot(int round);
    /*verilator no_inline_task*/
    logic [31:0] decode_before, cache_before, decode_now, cache_now;
    longint unsigned limit = cycle + HOT_LIMIT;
    read_counters(decode_before, cache_before);
    while (running() && cycle < limit) begin
      int unsigned cached, total;
      wait_cycles(POLL_CYCLES);
      read_counters(decode_now, cache_now);
      cached = cache_now - cache_before;
      total = cached + (decode_now - decode_before);
      if (cached > 0 && cached * 100 >= SHARE_TARGET * total) begin
        $display("progress: round %0d loop runs from the micro-op cache at cycle %0d (%0d of %0d uops in %0d cycles)",
                 round, cycle, cached, total, POLL_CYCLES);
        return;
      end
      decode_before = decode_now;
      cache_before = cache_now;
    end
    if (running())
      fail($sformatf("round %0d: the loop did not run from the micro-op cache within %0d cycles", round, HOT_LIMIT));
  endtask

  // Keep the loop on its back edge to the end of the round, with the exits taken out of the trace
  // ahead of delivery. The redirect of an exit leaves the fill idle long enough to write a line
  // that it drops on every pass in between.
  function automatic void hold_exits(int round);
    /*verilator no_inline_task*/
    int first = tb.backend.position + 2;
    exits_held = 1;
    for (int index = trace.size() - 1; index >= first; index--)
      if (trace[index] == jump_pc[round]) trace.delete(index);
  endfunction

  // Lines to clear, counting the loop's windows from 0: the first line of window 1 and the line
  // after the first line in windows 1 to CLEARED_WINDOWS
  function automatic bit find_targets(int round, ref int sets[$], ref int ways[$], ref bit in_tag[$]);
    /*verilator no_inline_task*/
    sets.delete();
    ways.delete();
    in_tag.delete();
    for (int window = 1; window <= CLEARED_WINDOWS; window++) begin
      logic [PC_WIDTH-1:0] base = loop_start[round] + WINDOW_BYTES * window;
      logic [82:0] tag;
      int set, way;
      if (!tb.probe.find_line(base, set, way)) return 0;
      if (window == 1) begin
        sets.push_back(set);
        ways.push_back(way);
        in_tag.push_back(0);
      end
      tag = tb.probe.peek_tag(set, way);
      if (!tb.probe.find_line(base + 2 * tag[38:34], set, way)) return 0;
      sets.push_back(set);
      ways.push_back(way);
      in_tag.push_back(window % 2 == 0);
    end
    return 1;
  endfunction

  // Upsets of the weights that the R7 test uses, all in one cycle, then a wait until each line is
  // counted as detected
  task automatic plant_upsets(int round);
    /*verilator no_inline_task*/
    int sets[$], ways[$];
    bit in_tag[$];
    bit found = 0;
    logic [PERF_COUNTER_WIDTH-1:0] count_before;

    // Wait for every target line
    for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running() && !found; wait_cycle++) begin
      found = find_targets(round, sets, ways, in_tag);
      if (!found) @(posedge clk);
    end
    if (!running()) return;
    if (!found) begin
      fail($sformatf("round %0d: the lines to clear were not all valid within %0d cycles", round, DETECT_WAIT));
      return;
    end

    // Flip every line at once
    hold_exits(round);
    count_before = tb.probe.detected_errors;
    foreach (sets[i]) begin
      int bits[$];
      string kind;
      tb.cache_tests.draw_pattern(in_tag[i] ? tb.probe.tag_bits() : tb.probe.line_bits(), bits, kind);
      foreach (bits[j]) begin
        if (in_tag[i]) tb.probe.flip_tag_bit(sets[i], ways[i], bits[j]);
        else tb.probe.flip_line_bit(sets[i], ways[i], bits[j]);
      end
      upsets_made[round]++;
      if (in_tag[i]) upsets_in_tags[round]++;
      $display("progress: upset %0d, %s in the %s of set %0d way %0d at cycle %0d", upsets_made[round], kind,
               in_tag[i] ? "tag" : "line", sets[i], ways[i], cycle);
    end

    // Wait for the detections
    for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running(); wait_cycle++) begin
      @(posedge clk);
      upsets_detected[round] = tb.probe.detected_errors - count_before;
      if (upsets_detected[round] >= upsets_made[round]) break;
    end
    $display("progress: %0d of %0d lines found in error by cycle %0d", upsets_detected[round], upsets_made[round], cycle);
  endtask

  // Counters over the measured window after the warm-up
  task automatic measure(int round);
    /*verilator no_inline_task*/
    logic [31:0] decode_first, decode_last, cache_first, cache_last;
    longint unsigned first_cycle, committed_first;
    wait_cycles(WARM_CYCLES);
    if (!running()) return;
    first_cycle = cycle;
    committed_first = committed_uops;
    read_counters(decode_first, cache_first);
    wait_cycles(MEASURE_CYCLES);
    if (!running()) return;
    read_counters(decode_last, cache_last);
    window_cycles[round] = cycle - first_cycle;
    committed_in_window[round] = committed_uops - committed_first;
    decode_delta[round] = decode_last - decode_first;
    cache_delta[round] = cache_last - cache_first;
    share[round] = decode_delta[round] + cache_delta[round] > 0 ?
        real'(cache_delta[round]) / real'(decode_delta[round] + cache_delta[round]) : 0.0;
    rounds_measured++;
    $display("loop shape round %0d: %0d decode-path and %0d micro-op cache uops in %0d cycles from cycle %0d, cache share %.1f%%, %.3f uops per cycle into delivery, %.3f committed",
             round, decode_delta[round], cache_delta[round], window_cycles[round], first_cycle, 100.0 * share[round],
             real'(decode_delta[round] + cache_delta[round]) / real'(window_cycles[round]),
             real'(committed_in_window[round]) / real'(window_cycles[round]));
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    extending = 1;
    for (int round = 0; round < ROUNDS && running(); round++) begin
      if (round > 0) begin
        next_round();
        while (running() && tb.backend.committed_position < round_first_position[round]) @(posedge clk);
      end
      $display("progress: round %0d starts at cycle %0d", round, cycle);
      if (upsets_planned > 0) begin
        wait_cycles(WARM_CYCLES);
        wait_hot(round);
        plant_upsets(round);
      end
      measure(round);
    end
    extending = 0;
    tb.backend.done = 1;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(rounds_measured == ROUNDS, $sformatf("%0d of %0d rounds measured", rounds_measured, ROUNDS));
    require(cfi_count[CFI_JUMP] >= ROUNDS, "the loops were left through their JAL");
    for (int round = 0; round < rounds_measured; round++) begin
      require(decode_delta[round] + cache_delta[round] > 0, $sformatf("round %0d: uops entered the delivery queue", round));
      if (upsets_planned > 0)
        require(upsets_detected[round] >= upsets_planned,
                $sformatf("round %0d: %0d of %0d planned upsets detected", round, upsets_detected[round], upsets_planned));
      require(share[round] * 100.0 >= real'(SHARE_TARGET),
              $sformatf("round %0d: cache share %.1f%% in the measured window, below the %0d%% target", round,
                        100.0 * share[round], SHARE_TARGET));
    end
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    for (int round = 0; round < rounds_measured; round++)
      $display("loop shape %s round %0d: cache share %.1f%% (target %0d%%), %.3f committed uops per cycle over %0d cycles%s",
               active_test, round, 100.0 * share[round], SHARE_TARGET,
               real'(committed_in_window[round]) / real'(window_cycles[round]), window_cycles[round],
               upsets_planned > 0 ? $sformatf(", after %0d upsets (%0d in tags), %0d detected", upsets_made[round],
                                              upsets_in_tags[round], upsets_detected[round]) : "");
  endfunction

endmodule
