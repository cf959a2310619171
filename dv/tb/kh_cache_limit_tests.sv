// Micro-op cache short lines in hot loops

module kh_cache_limit_tests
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

  localparam logic [PC_WIDTH-1:0] LIMIT_BASE = 40'h00_8010_0000;
  localparam int unsigned SHARE_TARGET = 85;
  localparam int unsigned WARM_PASSES = 50;
  localparam int unsigned MEASURED_PASSES = 100;
  localparam int unsigned SPARE_PASSES = 10;
  localparam int unsigned DRAW_ATTEMPTS = 1000;

  // Inner loop and the passes ahead of the measured loop
  localparam int unsigned TRAIN_PASSES = 300;
  localparam int unsigned SETTLE_PASSES = 10;
  localparam int unsigned REFILL_TRIPS = 20;
  localparam int unsigned SHORT_UOPS = 2;
  localparam int unsigned HEAD_LINE_UOPS = 3;

  // Trap loop
  localparam int unsigned HEAD_UOPS = 5;
  localparam int unsigned TAIL_UOPS = 7;

  // Loops that lose the line at the inner loop's start
  localparam int unsigned WINDOW_CHOICES = 1024;
  localparam int unsigned FIRST_TRACE = 600;
  localparam int unsigned TRACE_AHEAD = 64;
  localparam int unsigned POLL_CYCLES = 200;
  localparam int unsigned INIT_LIMIT = 5000;
  localparam int unsigned HOT_LIMIT = 40_000;
  localparam int unsigned INNER_CYCLES = 500;
  localparam int unsigned DETECT_WAIT = 100;
  localparam int unsigned RECOVERY_CYCLES = 1500;
  localparam int unsigned EARLY_OFFSET = 2000;
  localparam int unsigned LATE_OFFSET = 15_000;
  localparam int unsigned WINDOW_CYCLES = 3000;
  localparam int unsigned SOURCE_TAGS = 9;
  localparam int unsigned SOURCE_LINES = 10;
  localparam int unsigned DETECTED = 1;
  localparam int unsigned FIRST_HEAD_UOPS = 6;
  localparam int unsigned PROLOGUE_UOPS = 6;
  localparam int unsigned DATA_ROWS = 128;

  string active_test;
  longint unsigned cycle;

  // Layout
  logic [PC_WIDTH-1:0] loop_pcs[$];
  logic [PC_WIDTH-1:0] loop_start;
  logic [PC_WIDTH-1:0] short_pc;
  logic [PC_WIDTH-1:0] trap_pc;
  logic [PC_WIDTH-1:0] read_window;
  int pass_start[$];
  int clear_position;
  int check_position;
  int total_passes;

  // Figures
  bit init_done;
  bit cleared;
  bit short_seen, head_seen;
  int unsigned short_count, short_end, head_count, head_end;
  bit end_seen;
  int unsigned end_count, end_end;
  bit measured;
  logic [31:0] decode_first, cache_first, decode_last, cache_last;
  int unsigned reads_first[2], reads_last[2];
  longint unsigned cycle_first, cycle_last;

  // Lost-line loops
  logic [PC_WIDTH-1:0] prologue_pcs[$];
  logic [PC_WIDTH-1:0] prologue_pc;
  logic [PC_WIDTH-1:0] branch_pc, jump_pc;
  bit lost_line;
  bit extending;
  bit take_branch;
  int inner_position, exit_position;
  int unsigned head_uops;
  bit hot;
  longint unsigned hot_cycle, inner_cycle, upset_cycle, exit_cycle;
  bit upset_made, upset_in_tag;
  int upset_set, upset_way, upset_bit;
  logic [PC_WIDTH-1:0] upset_pc;
  int unsigned upset_count, upset_uops, upset_end;
  int unsigned rows_flipped;
  bit state_read, head_found, short_found;
  int head_set, head_way, short_set, short_way;
  int unsigned errors_counted, reports_expected, reports_other;
  longint unsigned report_cycle;
  int windows_measured;
  int unsigned decode_delta[2], cache_delta[2];
  longint unsigned window_start[2];

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"cache_limit_next_window", "cache_limit_trap_line", "cache_limit_line_error",
                        "cache_limit_tag_error", "cache_limit_first_line"};
  endfunction

  function automatic bit is_lost_line(string name);
    /*verilator no_inline_task*/
    return name inside {"cache_limit_line_error", "cache_limit_tag_error", "cache_limit_first_line"};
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

    lost_line = is_lost_line(name);

    // Keep the micro-op cache across the trap loop's traps, which stay in one privilege mode with
    // translation off
    if (name == "cache_limit_trap_line") trap_cache_flush = 0;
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

  // Full-size encoding in the custom-0 space, which the reference decodes as illegal
  function automatic logic [31:0] draw_illegal(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) begin
      logic [31:0] bits;
      uop_t decoded;
      bits = enc_i(pick(0, 4095), rand_reg(), pick(0, 7), rand_reg(), 7'h0b);
      decoded = kh_ref_pkg::decode(pc, bits);
      if (decoded.trap && decoded.trap_cause == CAUSE_ILLEGAL) return bits;
    end
    fail($sformatf("no illegal full-size instruction drawn for %h", pc));
    return 32'h0000_000b;
  endfunction

  // Place a drawn instruction of the loop, an ALU one when alu is set
  function automatic logic [PC_WIDTH-1:0] emit(logic [PC_WIDTH-1:0] pc, bit compressed, bit alu);
    /*verilator no_inline_task*/
    add_slot(pc, alu ? draw_alu(pc, compressed) : draw_plain(pc, compressed), SLOT_PLAIN);
    loop_pcs.push_back(pc);
    return pc + (compressed ? 2 : 4);
  endfunction

  // Add the inner loop at pc, its BNE back to pc and the JAL back to the loop's start
  function automatic void add_inner_loop(logic [PC_WIDTH-1:0] pc, bit alu);
    /*verilator no_inline_task*/
    short_pc = pc;
    pc = emit(pc, 0, alu);
    branch_pc = pc;
    add_slot(pc, enc_b(int'(short_pc - pc), pick(0, 15), pick(16, 31), 1), SLOT_PLAIN);
    loop_pcs.push_back(pc);
    jump_pc = pc + 4;
    add_slot(jump_pc, enc_j(int'(loop_start - jump_pc), 0), SLOT_PLAIN);
    loop_pcs.push_back(jump_pc);
  endfunction

  function automatic void check_layout(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] expected, string what);
    /*verilator no_inline_task*/
    if (pc != expected) fail($sformatf("layout: %s ends at %h, expected %h", what, pc, expected));
  endfunction

  // Passes of the loop, appended to the committed path
  function automatic void append_passes(int passes);
    /*verilator no_inline_task*/
    for (int pass = 0; pass < passes; pass++) begin
      pass_start.push_back(trace.size());
      foreach (loop_pcs[i]) trace.push_back(loop_pcs[i]);
    end
    total_passes = passes;
  endfunction

  // The loop starts at halfword 12 of window W and ends with a straddler at halfword 15, then runs
  // on in W+1 through a BNE at halfword 3 and a JAL back at halfword 5. The BNE is also the back
  // edge of an inner loop from halfword 1 of W+1, whose line ends at the BNE.
  function automatic void next_window_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = LIMIT_BASE + 40'h100;
    logic [PC_WIDTH-1:0] pc;

    // Lay out the head and its straddler
    loop_start = window + 24;
    pc = emit(loop_start, 0, 0);
    pc = emit(pc, 1, 0);
    pc = emit(pc, 0, 0);
    check_layout(pc, window + WINDOW_BYTES + 2, "the head and its straddler");

    // Add the inner loop and the jump back
    add_inner_loop(pc, 0);

    // Build the committed path: inner trips through the init sweep, single passes that fill the
    // head line and the long line at the inner loop's start, inner trips that fill the short line
    // once the long one is cleared, and the measured single passes
    trace.delete();
    flush_after.delete();
    pass_start.delete();
    for (int trip = 0; trip < TRAIN_PASSES; trip++) begin
      trace.push_back(short_pc);
      trace.push_back(branch_pc);
    end
    trace.push_back(jump_pc);
    for (int pass = 0; pass < SETTLE_PASSES; pass++) begin
      foreach (loop_pcs[i]) trace.push_back(loop_pcs[i]);
    end

    // The last single pass takes the BNE back into the inner loop
    void'(trace.pop_back());
    for (int trip = 0; trip < REFILL_TRIPS; trip++) begin
      if (trip == 1) clear_position = trace.size();
      if (trip == REFILL_TRIPS - 1) check_position = trace.size();
      trace.push_back(short_pc);
      trace.push_back(branch_pc);
    end
    trace.push_back(jump_pc);
    append_passes(WARM_PASSES + MEASURED_PASSES + SPARE_PASSES);

    read_window = window;
    region_low = LIMIT_BASE;
    region_high = jump_pc + 4;
    $display("program: loop %h to %h with a straddler at %h, inner loop %h to %h, %0d inner trips, %0d passes, %0d inner trips, then %0d passes",
             loop_start, jump_pc + 4, short_pc - 4, short_pc, branch_pc + 4, TRAIN_PASSES, SETTLE_PASSES,
             REFILL_TRIPS, total_passes);
  endfunction

  // Window A holds five full-size instructions from halfword 4 and an illegal one at its end, and
  // window B seven full-size instructions and the BNE back.
  function automatic void trap_line_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = LIMIT_BASE + 40'h200;
    logic [PC_WIDTH-1:0] pc;

    // Lay out both windows
    loop_start = window + 8;
    pc = loop_start;
    repeat (HEAD_UOPS) pc = emit(pc, 0, 0);
    trap_pc = pc;
    add_slot(pc, draw_illegal(pc), SLOT_PLAIN);
    loop_pcs.push_back(pc);
    pc += 4;
    check_layout(pc, window + WINDOW_BYTES, "window A");
    repeat (TAIL_UOPS) pc = emit(pc, 0, 0);
    check_layout(pc, window + 2 * WINDOW_BYTES - 4, "window B");
    add_slot(pc, enc_b(int'(loop_start - pc), pick(0, 15), pick(16, 31), 1), SLOT_PLAIN);
    loop_pcs.push_back(pc);

    // Build the committed path
    trace.delete();
    flush_after.delete();
    pass_start.delete();
    append_passes(WARM_PASSES + MEASURED_PASSES + SPARE_PASSES);

    short_pc = loop_start;
    read_window = window;
    region_low = LIMIT_BASE;
    region_high = pc + 4;
    $display("program: loop %h to %h, %0d instructions, an illegal instruction at %h, %0d passes",
             loop_start, pc + 4, loop_pcs.size(), trap_pc, total_passes);
  endfunction


  // ALU instruction, drawn until the reference decodes it as one
  function automatic logic [31:0] draw_alu(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    inst_class_e classes[4] = '{CLASS_OP, CLASS_OP_IMM, CLASS_OP_32, CLASS_OP_IMM_32};
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) begin
      logic [31:0] bits;
      uop_t decoded;
      bits = compressed ? {16'h0, rand_inst16(pick(1, 2))} : rand_inst32(classes[pick(0, $size(classes) - 1)]);
      decoded = kh_ref_pkg::decode(pc, bits);
      if (!decoded.trap && decoded.cfi == CFI_NONE && decoded.op == OP_ALU) return bits;
    end
    fail($sformatf("no %s ALU instruction drawn for %h", compressed ? "compressed" : "full-size", pc));
    return 32'h0000_0013;
  endfunction

  // The loop runs from a head in window W, whose last instruction straddles, through an ALU
  // instruction at halfword 1 of W+1, a BNE back to it (the inner loop) and a JAL back to the head.
  // The head starts at halfword 12 with three uops, or for the short first line at halfword 5 with
  // six, so that its block ends at the window end and the next block enters W+1 at halfword 1.
  //
  // With the head at halfword 12, the program enters W at its base and runs six full-size ALU
  // instructions once before it falls into the head. Their line takes way 0 of W's set, so the head
  // line, which continues it, is placed in data bank 1 and the line at W+0x22 behind it in bank 0.
  // The line of 2 uops that the inner loop writes after the error takes the way that line left,
  // which keeps it in the other bank from the head line.
  function automatic void lost_line_program(string name);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = LIMIT_BASE + 40'h400 + WINDOW_BYTES * pick(0, WINDOW_CHOICES - 1);
    logic [PC_WIDTH-1:0] pc;

    // Lay out the prologue
    prologue_pcs.delete();
    if (name != "cache_limit_first_line") begin
      pc = window;
      repeat (PROLOGUE_UOPS) begin
        add_slot(pc, draw_alu(pc, 0), SLOT_PLAIN);
        prologue_pcs.push_back(pc);
        pc += 4;
      end
      check_layout(pc, window + 24, "the prologue");
    end

    // Lay out the head and its straddler
    if (name == "cache_limit_first_line") begin
      loop_start = window + 10;
      pc = loop_start;
      repeat (FIRST_HEAD_UOPS) pc = emit(pc, 0, 1);
      head_uops = FIRST_HEAD_UOPS;
    end else begin
      loop_start = window + 24;
      pc = emit(loop_start, 0, 1);
      pc = emit(pc, 1, 1);
      pc = emit(pc, 0, 1);
      head_uops = HEAD_LINE_UOPS;
    end
    check_layout(pc, window + WINDOW_BYTES + 2, "the head and its straddler");

    // Add the inner loop and the jump back
    add_inner_loop(pc, 1);

    // Start with passes of the loop, and extend the path as the test goes
    trace.delete();
    flush_after.delete();
    pass_start.delete();
    inner_position = -1;
    exit_position = -1;
    foreach (prologue_pcs[i]) trace.push_back(prologue_pcs[i]);
    trace.push_back(loop_start);
    extend_path(FIRST_TRACE - trace.size());

    prologue_pc = prologue_pcs.size() > 0 ? prologue_pcs[0] : loop_start;
    read_window = window;
    region_low = LIMIT_BASE;
    region_high = jump_pc + 4;
    $display("program: loop %h to %h with %0d head uops to a straddler at %h, inner loop %h to %h, entered at %h",
             loop_start, jump_pc + 4, head_uops, short_pc - 4, short_pc, branch_pc + 4, trace[0]);
  endfunction

  // Next PCs of the committed path. The BNE is taken while take_branch is set, and the first
  // inner trip and the first exit after it are recorded.
  function automatic void extend_path(int count);
    /*verilator no_inline_task*/
    repeat (count) begin
      logic [PC_WIDTH-1:0] last = trace[trace.size() - 1];
      if (last == branch_pc) begin
        if (take_branch && inner_position < 0) inner_position = trace.size();
        if (!take_branch && inner_position >= 0 && exit_position < 0) exit_position = trace.size();
        trace.push_back(take_branch ? short_pc : jump_pc);
      end else if (last == jump_pc) begin
        trace.push_back(loop_start);
      end else begin
        foreach (loop_pcs[i]) begin
          if (loop_pcs[i] == last) begin
            trace.push_back(loop_pcs[i+1]);
            break;
          end
        end
      end
    end
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    loop_pcs.delete();
    if (name == "cache_limit_next_window") next_window_program();
    else if (name == "cache_limit_trap_line") trap_line_program();
    else lost_line_program(name);
    return 1;
  endfunction

  // Commit 2 to 8 cycles after delivery, and a path kept ahead of delivery
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle = 0;
    else begin
      cycle++;
      if (lost_line) commit_latency = $urandom_range(8, 2);
      if (extending && tb.backend.position + TRACE_AHEAD >= trace.size()) extend_path(TRACE_AHEAD);
    end
  end

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && error_count == 0 && !tb.backend.done;
  endfunction

  // Wait until delivery reaches a trace position
  task automatic wait_position(int position);
    /*verilator no_inline_task*/
    while (running() && tb.backend.position < position) @(posedge clk);
  endtask

  function automatic int unsigned reads_of(int window);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] pa = pa_of(read_window + window * WINDOW_BYTES);
    return window_reads.exists(pa) ? window_reads[pa] : 0;
  endfunction

  // Uop count and end halfword of the valid line at pc
  function automatic bit line_shape(logic [PC_WIDTH-1:0] pc, output int unsigned count,
                                    output int unsigned end_halfword);
    /*verilator no_inline_task*/
    int set, way;
    logic [82:0] tag;
    count = 0;
    end_halfword = 0;
    if (!tb.probe.find_line(pc, set, way)) return 0;
    tag = tb.probe.peek_tag(set, way);
    count = tag[41:39];
    end_halfword = tag[38:34];
    return 1;
  endfunction

  task automatic read_counters(output logic [31:0] decode_count, output logic [31:0] cache_count);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of("DECODE_UOPS"), decode_count);
    tb.apb.read_data(offset_of("CACHE_UOPS"), cache_count);
  endtask

  task automatic read_init_done();
    /*verilator no_inline_task*/
    logic [31:0] status;
    tb.apb.read_data(offset_of("STATUS"), status);
    init_done = get(status, "STATUS", "INIT_DONE") != 0;
    $display("progress: cycle %0d, trace position %0d, STATUS.INIT_DONE %0d", cycle, tb.backend.position,
             init_done);
  endtask

  // Counters, L1I reads and the line at short_pc over the measured passes
  task automatic measure();
    /*verilator no_inline_task*/
    // Take the figures at the first measured pass
    wait_position(pass_start[WARM_PASSES]);
    if (!running()) return;
    cycle_first = cycle;
    foreach (reads_first[w]) reads_first[w] = reads_of(w);
    read_counters(decode_first, cache_first);
    if (active_test == "cache_limit_trap_line") read_init_done();
    $display("progress: pass %0d of the loop at cycle %0d", WARM_PASSES, cycle_first);

    // Take them again after the last one
    wait_position(pass_start[WARM_PASSES + MEASURED_PASSES]);
    if (!running()) return;
    cycle_last = cycle;
    foreach (reads_last[w]) reads_last[w] = reads_of(w);
    read_counters(decode_last, cache_last);
    end_seen = line_shape(short_pc, end_count, end_end);
    measured = 1;
    $display("progress: pass %0d of the loop at cycle %0d, %0d decode and %0d cache uops since pass %0d",
             WARM_PASSES + MEASURED_PASSES, cycle_last, decode_last - decode_first, cache_last - cache_first,
             WARM_PASSES);
  endtask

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
    cleared = 1;
    $display("progress: cycle %0d cleared the line at %h in set %0d way %0d", cycle, pc, set, way);
  endtask

  task automatic next_window_test();
    int unsigned count, end_halfword;

    // Clear the long line at the inner loop's start. The first single pass wrote it beside the head
    // line, and the test stands for its loss, after which the inner trips leave the short line.
    wait_position(clear_position);
    if (!running()) return;
    read_init_done();
    if (line_shape(short_pc, count, end_halfword))
      $display("progress: cycle %0d, line at %h holds %0d uops to halfword %0d", cycle, short_pc, count, end_halfword);
    clear_line(short_pc);

    // Check both lines on the last inner trip
    wait_position(check_position);
    if (!running()) return;
    short_seen = line_shape(short_pc, short_count, short_end);
    head_seen = line_shape(loop_start, head_count, head_end);
    $display("progress: cycle %0d, last inner trip, line at %h %s (%0d uops, end halfword %0d), line at %h %s (%0d uops, end halfword %0d)",
             cycle, short_pc, short_seen ? "present" : "absent", short_count, short_end, loop_start,
             head_seen ? "present" : "absent", head_count, head_end);
    measure();
  endtask


  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) if (running()) @(posedge clk);
  endtask

  task automatic wait_until(longint unsigned last_cycle);
    /*verilator no_inline_task*/
    while (running() && cycle < last_cycle) @(posedge clk);
  endtask

  // Poll STATUS until the init sweep has ended
  task automatic wait_init();
    /*verilator no_inline_task*/
    longint unsigned limit = cycle + INIT_LIMIT;
    while (running() && !init_done && cycle < limit) begin
      wait_cycles(POLL_CYCLES / 2);
      read_init_done();
    end
    if (running() && !init_done) fail($sformatf("STATUS.INIT_DONE still low after %0d cycles", INIT_LIMIT));
  endtask

  // Run passes until a whole poll interval takes no uop from decode
  task automatic wait_hot();
    /*verilator no_inline_task*/
    logic [31:0] decode_before, cache_before, decode_now, cache_now;
    longint unsigned limit = cycle + HOT_LIMIT;
    read_counters(decode_before, cache_before);
    while (running() && !hot && cycle < limit) begin
      wait_cycles(POLL_CYCLES);
      read_counters(decode_now, cache_now);
      if (decode_now == decode_before && cache_now != cache_before) begin
        $display("progress: cycle %0d, %0d cache uops and none from decode in %0d cycles", cycle, cache_now - cache_before,
                 POLL_CYCLES);
        hot = 1;
        hot_cycle = cycle;
      end
      decode_before = decode_now;
      cache_before = cache_now;
    end
    if (!hot && running())
      fail($sformatf("the loop did not take every uop from the micro-op cache within %0d cycles", HOT_LIMIT));
  endtask

  // Print the set, way and data bank of the valid line at pc
  function automatic bit show_line(logic [PC_WIDTH-1:0] pc, string what, output int set, output int way);
    /*verilator no_inline_task*/
    int unsigned count, end_halfword;
    if (!line_shape(pc, count, end_halfword) || !tb.probe.find_line(pc, set, way)) begin
      $display("progress: cycle %0d, %s at %h absent", cycle, what, pc);
      return 0;
    end
    $display("progress: cycle %0d, %s at %h in set %0d way %0d, data bank %0d (%0d uops to halfword %0d)", cycle,
             what, pc, set, way, way % 2, count, end_halfword);
    return 1;
  endfunction

  // Flip one bit of the line at short_pc in its tag entry, or one bit in every row of the data
  // bank that holds it. The way is found from the tag entries and valid flops, which are only read.
  task automatic plant_upset(bit in_tag);
    /*verilator no_inline_task*/
    int set, way;
    @(negedge clk);
    upset_in_tag = in_tag;
    upset_pc = short_pc;

    // Show where the loop's lines are
    if (prologue_pcs.size() > 0) void'(show_line(prologue_pc, "prologue line", set, way));
    void'(show_line(loop_start, "head line", set, way));
    if (!line_shape(short_pc, upset_uops, upset_end) || !tb.probe.find_line(short_pc, upset_set, upset_way)) begin
      $display("progress: cycle %0d, no valid line at %h to flip", cycle, short_pc);
      return;
    end

    // Flip the bits
    upset_count = tb.probe.detected_errors;
    report_cycle = tb.safety.cycle;
    if (in_tag) begin
      upset_bit = pick(0, tb.probe.tag_bits() - 1);
      tb.probe.flip_tag_bit(upset_set, upset_way, upset_bit);
      $display("progress: cycle %0d, flipped bit %0d of the tag entry of the line at %h (set %0d way %0d, %0d uops to halfword %0d)",
               cycle, upset_bit, short_pc, upset_set, upset_way, upset_uops, upset_end);
    end else begin
      for (int row = 0; row < DATA_ROWS; row++) begin
        int unsigned column = pick(0, tb.probe.line_bits() - 1);
        if (row == 4 * upset_set + upset_way / 2) upset_bit = column;
        tb.probe.flip_data_bit(upset_way % 2, row, column);
        rows_flipped++;
      end
      $display("progress: cycle %0d, flipped one bit in each of the %0d rows of data bank %0d, bit %0d of the line at %h (set %0d way %0d, %0d uops to halfword %0d)",
               cycle, rows_flipped, upset_way % 2, upset_bit, short_pc, upset_set, upset_way, upset_uops, upset_end);
    end
    upset_made = 1;
    upset_cycle = cycle;
  endtask

  // Count the detections and the fault events that follow the upset
  task automatic wait_detection();
    /*verilator no_inline_task*/
    int unsigned expected_source = upset_in_tag ? SOURCE_TAGS : SOURCE_LINES;
    for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running(); wait_cycle++) begin
      @(posedge clk);
      if (tb.safety.count_events(expected_source, DETECTED, report_cycle) > 0) break;
    end
    errors_counted = tb.probe.detected_errors - upset_count;
    reports_expected = tb.safety.count_events(expected_source, DETECTED, report_cycle);
    reports_other = tb.safety.count_events(upset_in_tag ? SOURCE_LINES : SOURCE_TAGS, DETECTED, report_cycle);
    $display("progress: cycle %0d, %0d lines counted in error, %0d detected events from source %0d, %0d from source %0d",
             cycle, errors_counted, reports_expected, expected_source, reports_other,
             upset_in_tag ? SOURCE_LINES : SOURCE_TAGS);
  endtask

  // Counters over one window that starts a given number of cycles after the exit
  task automatic measure_window(int index, int unsigned offset);
    /*verilator no_inline_task*/
    logic [31:0] decode_start, cache_start, decode_end, cache_end;
    wait_until(exit_cycle + offset);
    if (!running()) return;
    window_start[index] = cycle;
    read_counters(decode_start, cache_start);
    wait_cycles(WINDOW_CYCLES);
    if (!running()) return;
    read_counters(decode_end, cache_end);
    decode_delta[index] = decode_end - decode_start;
    cache_delta[index] = cache_end - cache_start;
    windows_measured++;
    $display("progress: cycles %0d to %0d after the exit, %0d decode and %0d cache uops, cache share %.1f%%",
             window_start[index] - exit_cycle, cycle - exit_cycle, decode_delta[index], cache_delta[index],
             window_share(index));
  endtask

  task automatic lost_line_test(string name);
    int unsigned count, end_halfword;
    extending = 1;

    // Run the loop without the inner trips until it comes from the cache
    wait_init();
    wait_hot();
    if (!running()) return;

    // Take the BNE, then lose the line at the inner loop's start
    take_branch = 1;
    while (running() && inner_position < 0) @(posedge clk);
    wait_position(inner_position);
    if (!running()) return;
    inner_cycle = cycle;
    $display("progress: cycle %0d, first inner trip", inner_cycle);
    wait_cycles(INNER_CYCLES);
    if (!running()) return;
    plant_upset(name == "cache_limit_tag_error");
    if (!upset_made) return;
    wait_detection();

    // Check both lines after the inner trips, then leave the inner loop for good
    wait_until(upset_cycle + RECOVERY_CYCLES);
    if (!running()) return;
    short_seen = line_shape(short_pc, short_count, short_end);
    head_seen = line_shape(loop_start, head_count, head_end);
    $display("progress: cycle %0d, last inner trips, line at %h %s (%0d uops, end halfword %0d), line at %h %s (%0d uops, end halfword %0d)",
             cycle, short_pc, short_seen ? "present" : "absent", short_count, short_end, loop_start,
             head_seen ? "present" : "absent", head_count, head_end);
    head_found = show_line(loop_start, "head line", head_set, head_way);
    short_found = show_line(short_pc, "inner loop's line", short_set, short_way);
    state_read = 1;
    take_branch = 0;
    while (running() && exit_position < 0) @(posedge clk);
    wait_position(exit_position);
    if (!running()) return;
    exit_cycle = cycle;
    $display("progress: cycle %0d, the BNE falls through from here on", exit_cycle);

    // Measure twice, then let the path run out
    measure_window(0, EARLY_OFFSET);
    measure_window(1, LATE_OFFSET);
    end_seen = line_shape(short_pc, end_count, end_end);
    measured = windows_measured == 2;
    extending = 0;
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    if (name == "cache_limit_next_window") next_window_test();
    else if (name == "cache_limit_trap_line") measure();
    else lost_line_test(name);
  endtask

  function automatic real share();
    /*verilator no_inline_task*/
    longint unsigned decode_uops = decode_last - decode_first;
    longint unsigned cache_uops = cache_last - cache_first;
    return decode_uops + cache_uops > 0 ? 100.0 * real'(cache_uops) / real'(decode_uops + cache_uops) : 0.0;
  endfunction

  function automatic real window_share(int index);
    /*verilator no_inline_task*/
    int unsigned total = decode_delta[index] + cache_delta[index];
    return total > 0 ? 100.0 * real'(cache_delta[index]) / real'(total) : 0.0;
  endfunction

  function automatic bit share_met();
    /*verilator no_inline_task*/
    longint unsigned decode_uops = decode_last - decode_first;
    longint unsigned cache_uops = cache_last - cache_first;
    return decode_uops + cache_uops > 0 && 100 * cache_uops >= SHARE_TARGET * (decode_uops + cache_uops);
  endfunction


  function automatic void lost_line_checks();
    /*verilator no_inline_task*/
    string kind = upset_in_tag ? "tag" : "line";
    int unsigned source = upset_in_tag ? SOURCE_TAGS : SOURCE_LINES;
    require(init_done, "STATUS.INIT_DONE set before the loop was measured");
    require(hot, "every uop of the loop from the micro-op cache before the BNE was taken");
    require(upset_made, $sformatf("a valid line at %h to flip after %0d cycles of inner trips", short_pc, INNER_CYCLES));
    if (!upset_made) return;
    require(reports_expected > 0,
            $sformatf("a detected %s error event (source %0d) within %0d cycles of the upset", kind, source, DETECT_WAIT));
    require(errors_counted == 1, $sformatf("one line counted in error after the upset (%0d counted)", errors_counted));
    require(head_seen && head_count == head_uops && head_end == 17,
            $sformatf("a straddling line of %0d uops at %h at the end of the inner trips", head_uops, loop_start));
    require(short_seen && short_count == SHORT_UOPS && short_end == 5,
            $sformatf("a line of %0d uops to halfword 5 at %h at the end of the inner trips", SHORT_UOPS, short_pc));

    // Check that one lookup can read the head line and the line of 2 uops
    if (prologue_pcs.size() > 0)
      require(state_read && head_found && short_found && head_way % 2 != short_way % 2,
              $sformatf("the head line at %h (way %0d) and the line at %h (way %0d) in different data banks at the end of the inner trips, the state that the test is for",
                        loop_start, head_found ? head_way : -1, short_pc, short_found ? short_way : -1));
    require(measured, $sformatf("two windows of %0d cycles measured after the exit", WINDOW_CYCLES));
    for (int index = 0; index < windows_measured; index++) begin
      int unsigned total = decode_delta[index] + cache_delta[index];
      require(total > 0 && 100 * cache_delta[index] >= SHARE_TARGET * total,
              $sformatf("cache share %.1f%% over cycles %0d to %0d after the exit of the loop from %h, at least %0d%% required",
                        window_share(index), window_start[index] - exit_cycle,
                        window_start[index] - exit_cycle + WINDOW_CYCLES, loop_start, SHARE_TARGET));
    end
  endfunction

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    if (lost_line) begin
      lost_line_checks();
      return;
    end
    require(measured, $sformatf("%0d passes of the loop measured", WARM_PASSES + MEASURED_PASSES));
    if (!measured) return;
    if (name == "cache_limit_next_window") begin
      require(init_done, $sformatf("STATUS.INIT_DONE set when the line at %h was cleared", short_pc));
      require(cleared, $sformatf("the line at %h cleared ahead of the last inner trips", short_pc));
      require(head_seen && head_count == HEAD_LINE_UOPS && head_end == 17,
              $sformatf("a straddling line of %0d uops at %h on the last inner trip", HEAD_LINE_UOPS, loop_start));
      require(short_seen && short_count == SHORT_UOPS && short_end < 16,
              $sformatf("a short line of %0d uops at %h on the last inner trip", SHORT_UOPS, short_pc));
    end else begin
      require(init_done, "STATUS.INIT_DONE set when the measured passes began");
      require(trap_count[CAUSE_ILLEGAL] == total_passes,
              $sformatf("one illegal-instruction trap a pass (%0d in %0d passes)", trap_count[CAUSE_ILLEGAL],
                        total_passes));
    end
    require(share_met(), $sformatf("cache share %.1f%% over passes %0d to %0d of the loop from %h, at least %0d%% required",
                                   share(), WARM_PASSES, WARM_PASSES + MEASURED_PASSES, loop_start, SHARE_TARGET));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    if (lost_line) begin
      for (int index = 0; index < windows_measured; index++)
        $display("cache limit %s: cache share %.1f%% over cycles %0d to %0d after the exit (%0d decode, %0d cache uops)",
                 active_test, window_share(index), window_start[index] - exit_cycle,
                 window_start[index] - exit_cycle + WINDOW_CYCLES, decode_delta[index], cache_delta[index]);
      $display("cache limit %s: inner trips from cycle %0d, upset at cycle %0d, exit at cycle %0d", active_test,
               inner_cycle, upset_cycle, exit_cycle);
      $display("cache limit %s: line at %h %s at the end (%0d uops, end halfword %0d)", active_test, short_pc,
               end_seen ? "present" : "absent", end_count, end_end);
      return;
    end
    if (!measured) return;
    $display("cache limit %s: cache share %.1f%% over passes %0d to %0d (%0d decode, %0d cache uops in %0d cycles, %.2f decode uops a pass)",
             active_test, share(), WARM_PASSES, WARM_PASSES + MEASURED_PASSES, decode_last - decode_first,
             cache_last - cache_first, cycle_last - cycle_first,
             real'(decode_last - decode_first) / real'(MEASURED_PASSES));
    $display("cache limit %s: L1I reads in those passes: %0d of %h and %0d of %h",
             active_test, reads_last[0] - reads_first[0], read_window, reads_last[1] - reads_first[1],
             read_window + WINDOW_BYTES);
    $display("cache limit %s: line at %h %s at the end (%0d uops, end halfword %0d)", active_test, short_pc,
             end_seen ? "present" : "absent", end_count, end_end);
  endfunction

endmodule
