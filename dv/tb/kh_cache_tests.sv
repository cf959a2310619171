// Micro-op cache tests: programs, mid-run events and end checks

module kh_cache_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      itlb_req_valid,
    input logic                      itlb_req_ready,
    input logic [      PC_WIDTH-1:0] itlb_req_vaddr,
    input logic                      l1i_req_valid,
    input logic                      l1i_req_ready,
    input logic [      PA_WIDTH-1:0] l1i_req_paddr,
    input logic                      redirect_valid
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] CODE_BASE = 40'h00_8000_0000;
  localparam logic [PC_WIDTH-1:0] HIGH_OFFSET = 40'h80_0000_0000;
  localparam logic [PC_WIDTH-1:0] PAGED_BASE = 40'h00_4000_0000;
  localparam int unsigned DETECT_WAIT = 3000;
  localparam int unsigned FILL_QUIET = 64;

  // Size the R7 run by instructions. The hot loop runs from the micro-op cache at about 3 uops a
  // cycle and an injection takes 30 to 100 cycles, so a run of a few hundred passes ends too early.
  localparam int unsigned R7_INSTRUCTIONS = 48000;

  // Mixed cache traffic: trace length, the share of the trace run before the late phase, and the
  // least micro-op cache share of the uops delivered up to then
  localparam int unsigned RANDOM_INSTRUCTIONS = 5000;
  localparam int unsigned LATE_PHASE_PERCENT = 90;
  localparam int unsigned RANDOM_CACHE_PERCENT = 30;

  // Loop sites
  logic [PC_WIDTH-1:0] loop_start;
  logic [PC_WIDTH-1:0] loop_window;
  logic [PC_WIDTH-1:0] load_pc;
  int loop_length;
  int iterations;
  logic [PC_WIDTH-1:0] other_start;

  // Event counts
  int unsigned cycle;
  int unsigned fill_flushes;
  int unsigned fill_notices;
  int unsigned injections;
  int unsigned injections_detected;
  int unsigned injection_kinds[string];
  int unsigned detected_rises;
  bit valid_flip_done;
  logic [PERF_COUNTER_WIDTH-1:0] detected_before_flip;
  bit phase_cache_grew;
  bit continuation_found;
  int unsigned dense_window_uops[17];

  // Path switches seen on the counters, and back-end redirects close to them
  int unsigned path_switches[2];
  int unsigned redirects_near_switch[2];
  int unsigned switch_flushes;
  longint unsigned last_switch_cycle[2];
  int last_path;
  logic [PERF_COUNTER_WIDTH-1:0] previous_decode_count;
  logic [PERF_COUNTER_WIDTH-1:0] previous_cache_count;
  bit switch_now;

  // Requests with PC bit 39 set
  int unsigned itlb_high_requests;
  int unsigned l1i_high_requests;
  int unsigned itlb_requests;

  // Counter snapshot
  typedef struct {
    int position;
    logic [PERF_COUNTER_WIDTH-1:0] decode_count;
    logic [PERF_COUNTER_WIDTH-1:0] cache_count;
    logic [PERF_COUNTER_WIDTH-1:0] detected;
  } snapshot_t;

  // Late phase of the mixed traffic
  int unsigned late_pin_permille;
  bit late_phase_started;
  snapshot_t before_late;

  function automatic snapshot_t snap();
    /*verilator no_inline_task*/
    snapshot_t value;
    value.position = tb.backend.committed_position;
    value.decode_count = tb.probe.decode_count;
    value.cache_count = tb.probe.cache_count;
    value.detected = tb.probe.detected_errors;
    return value;
  endfunction

  function automatic void report_phase(string name, snapshot_t first, snapshot_t last);
    /*verilator no_inline_task*/
    int unsigned decode_delta = last.decode_count - first.decode_count;
    int unsigned cache_delta = last.cache_count - first.cache_count;
    real share = (decode_delta + cache_delta) > 0 ? real'(cache_delta) / real'(decode_delta + cache_delta) : 0.0;
    $display("phase %s: trace positions %0d to %0d, decode path %0d uops, micro-op cache %0d uops (share %.3f), detected errors +%0d",
             name, first.position, last.position, decode_delta, cache_delta, share, last.detected - first.detected);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_path = -1;
      previous_decode_count = '0;
      previous_cache_count = '0;
      switch_now = 0;
    end else begin
      bit decode_moved, cache_moved;
      cycle++;
      decode_moved = tb.probe.decode_count != previous_decode_count;
      cache_moved = tb.probe.cache_count != previous_cache_count;
      switch_now = 0;
      if (cache_moved && !decode_moved) begin
        if (last_path == 0) begin
          path_switches[0]++;
          last_switch_cycle[0] = cycle;
          switch_now = 1;
        end
        last_path = 1;
      end else if (decode_moved && !cache_moved) begin
        if (last_path == 1) begin
          path_switches[1]++;
          last_switch_cycle[1] = cycle;
          switch_now = 1;
        end
        last_path = 0;
      end
      for (int direction = 0; direction < 2; direction++) begin
        if (redirect_valid && path_switches[direction] > 0 && cycle - last_switch_cycle[direction] <= 8)
          redirects_near_switch[direction]++;
      end
      previous_decode_count = tb.probe.decode_count;
      previous_cache_count = tb.probe.cache_count;

      if (itlb_req_valid && itlb_req_ready) begin
        itlb_requests++;
        if (itlb_req_vaddr[PC_WIDTH-1]) itlb_high_requests++;
      end
      if (l1i_req_valid && l1i_req_ready && l1i_req_paddr[PA_WIDTH-1]) l1i_high_requests++;
    end
  end

  // Knobs of each test, before plusargs
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    case (name)
      "ucache_r1_straddle_loop", "ucache_r6_valid_flip", "ucache_r7_line_errors", "high_address": begin
        l1i_max_latency = 3;
        itlb_max_latency = 2;
      end
      "ucache_flush_during_fill", "ucache_evict_during_fill", "ucache_long_blocks": ;
      "ucache_path_switch": begin
        flush_permille = 3;
        switch_flush_percent = 20;
      end
      "ucache_random": begin
        tb.randomize_knobs();

        // Space the events so that the loops refill and hit between two of them
        flush_permille = $urandom_range(2, 0);
        target_fault_permille = $urandom_range(1, 0);
        evict_percent = $urandom_range(1, 0);
        code_evict_permille = $urandom_range(2, 1);
        patch_percent = $urandom_range(100, 20);
        fill_flush_permille = $urandom_range(6, 1);
        switch_flush_percent = $urandom_range(10, 0);

        // Keep the safe-state pin and background writes of CONTROL and SAFE_CONTROL for the late
        // phase. Safe state and a cleared UCACHE_ENABLE take the cache out of use until the end of
        // the run, because nothing in this test writes REENABLE or sets the enable again.
        late_pin_permille = safe_pin_permille;
        safe_pin_permille = 0;
        apb_spare_controls = 1;
      end
      default: return 0;
    endcase
    return 1;
  endfunction

  // Loop of one straddle site, run many times and at least for the given number of instructions
  function automatic void straddle_loop_program(int passes, int least_instructions = 0);
    /*verilator no_inline_task*/
    loop_window = CODE_BASE + 40'h1020;
    region_low = CODE_BASE + 40'h1000;
    region_high = CODE_BASE + 40'h1080;
    // Start at halfword 10 or later, so that at most six uops reach the load and the loop's first
    // line is the straddling one. A lookup then reads the continuation line as its second line. From
    // an earlier start the block can need a third line, which no lookup reads.
    loop_start = build_straddle_loop(loop_window, 2 * pick(10, 14), pick(2, 4), load_pc);
    trace.delete();
    void'(append_loop(loop_start, 1, '0));
    loop_length = trace.size();
    if (passes * loop_length < least_instructions) passes = (least_instructions + loop_length - 1) / loop_length;
    trace.delete();
    void'(append_loop(loop_start, passes, '0));
    iterations = passes;
  endfunction

  // Dense loops one after another, each run several times, in rounds
  function automatic void dense_program(int loops, int rounds, int passes_low, int passes_high);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = CODE_BASE;
    logic [PC_WIDTH-1:0] starts[$];
    logic [PC_WIDTH-1:0] exits[$];
    int next_uops = 8;
    region_low = CODE_BASE;
    for (int i = 0; i < loops; i++) begin
      logic [PC_WIDTH-1:0] start, exit_jump;
      int uops[$];
      int windows;
      windows = pick(1, 3);
      for (int w = 0; w < windows; w++) begin
        if (w == 0 && i % 4 == 0) uops.push_back(7);
        else begin
          uops.push_back(next_uops);
          next_uops = next_uops == 16 ? 8 : next_uops + 1;
        end
        dense_window_uops[uops[w]]++;
      end
      exit_jump = build_dense_loop(window, uops, start);
      starts.push_back(start);
      exits.push_back(exit_jump);
      window = window_base(exit_jump) + 64;
    end
    region_high = window;
    foreach (exits[i]) patch_jump(exits[i], starts[(i + 1) % loops]);
    trace.delete();
    for (int round = 0; round < rounds; round++)
      foreach (starts[i]) void'(append_loop(starts[i], pick(passes_low, passes_high), '0));
  endfunction

  // Straight instruction that neither traps nor transfers, drawn from every class
  function automatic logic [PC_WIDTH-1:0] emit_loop_plain(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    for (int attempt = 0; attempt < 8; attempt++) begin
      logic [31:0] bits;
      uop_t decoded;
      bits = compressed ? {16'h0, rand_inst16(pick(0, 2))} : rand_inst32(inst_class_e'(pick(0, CLASS_COUNT - 1)));
      decoded = kh_ref_pkg::decode(pc, bits);
      if (decoded.trap || decoded.cfi != CFI_NONE) continue;
      add_slot(pc, bits, SLOT_PLAIN);
      return pc + (compressed ? 2 : 4);
    end
    return emit_mutable(pc, compressed);
  endfunction

  // Loops of random code at any entry halfword, each closed by a BNE and left through a JAL to the
  // next. Forward branches inside a body fall through on the committed path. An illegal
  // instruction is placed only after a back edge, so it traps once a run of its loop.
  function automatic void random_loop_program(bit paged, mix_t mix, int passes_low, int passes_high,
                                              int least_instructions);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] base = paged ? PAGED_BASE : CODE_BASE;
    logic [PC_WIDTH-1:0] pc;
    logic [PC_WIDTH-1:0] starts[$];
    logic [PC_WIDTH-1:0] exits[$];
    int branch_funct3[6] = '{0, 1, 4, 5, 6, 7};
    int loops = pick(4, 8);
    if (paged) begin
      enable_paging();
      map_range(base, 2, 28'h00200);
    end
    region_low = base;
    pc = base + 2 * pick(0, 15);
    for (int i = 0; i < loops; i++) begin
      logic [PC_WIDTH-1:0] start, body_end;
      int branches[$];

      // Lay out the body
      start = pc;
      body_end = pc + pick(24, 120);
      while (pc < body_end) begin
        if (chance(mix.cfi_percent)) begin
          branches.push_back(code.size());
          if (chance(mix.compressed_percent)) begin
            add_slot(pc, {16'h0, enc_cbranch(chance(50), pick(0, 7), 0)}, SLOT_CBRANCH);
            pc += 2;
          end else begin
            add_slot(pc, enc_b(0, rand_reg(), rand_reg(), branch_funct3[pick(0, 5)]), SLOT_BRANCH);
            pc += 4;
          end
        end else pc = emit_loop_plain(pc, chance(mix.compressed_percent));
      end
      add_slot(pc, enc_b(int'(start - pc), 0, 1, 1), SLOT_PLAIN);

      // Point the forward branches at later instructions of the body, up to the back edge
      foreach (branches[b]) begin
        int slot, distance;
        slot = branches[b];
        distance = int'(code[pick(slot + 1, code.size() - 1)].pc - code[slot].pc);
        if (code[slot].kind == SLOT_CBRANCH && distance > 254) distance = int'(code[slot + 1].pc - code[slot].pc);
        code[slot].bits = code[slot].kind == SLOT_CBRANCH ?
            {16'h0, enc_cbranch(code[slot].bits[13], code[slot].bits[9:7], distance)} :
            enc_b(distance, code[slot].bits[24:20], code[slot].bits[19:15], code[slot].bits[14:12]);
        code[slot].kind = SLOT_PLAIN;
        put_inst(code[slot].pc, code[slot].bits);
      end

      // Leave the loop, through an illegal instruction now and then
      pc += 4;
      if (chance(10 * mix.illegal_percent)) pc = emit_illegal(pc);
      add_slot(pc, enc_j(0, 0), SLOT_PLAIN);
      starts.push_back(start);
      exits.push_back(pc);
      pc += 4 + 2 * pick(0, 40);
    end
    region_high = pc + 64;
    foreach (exits[i]) patch_jump(exits[i], starts[(i + 1) % loops]);

    // Run every loop in turn until the trace is long enough
    trace.delete();
    for (int i = 0; trace.size() < least_instructions; i = (i + 1) % loops)
      void'(append_loop(starts[i], pick(passes_low, passes_high), '0));
  endfunction

  // The same loop shape at a PC with bit 39 clear and at the PC with bit 39 set, run in turns
  function automatic void high_pc_program(int rounds);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window = CODE_BASE + 40'h200;
    logic [PC_WIDTH-1:0] pc;
    int first_slot = code.size();
    loop_start = window + 2 * pick(0, 6);
    pc = loop_start;
    while (pc < window + 62) pc = emit_mutable(pc, window + 62 - pc < 4 || chance(50));
    add_slot(pc, enc_i(pick(0, 4095), rand_reg(), 2, rand_reg(), 7'h03), SLOT_PLAIN);
    pc += 4;
    pc = emit_mutable(pc, chance(50));
    add_slot(pc, enc_b(int'(loop_start - pc), 0, 1, 1), SLOT_PLAIN);
    add_slot(pc + 4, enc_i(0, 6, 0, 0, 7'h67), SLOT_PLAIN);
    copy_loop_shape(first_slot, code.size() - 1, HIGH_OFFSET);
    other_start = loop_start + HIGH_OFFSET;
    region_low = CODE_BASE;
    region_high = HIGH_OFFSET + CODE_BASE + 40'h1000;
    trace.delete();
    for (int round = 0; round < rounds; round++) begin
      void'(append_loop(loop_start, pick(2, 8), other_start));
      void'(append_loop(other_start, pick(2, 8), loop_start));
    end
  endfunction

  // Program of each test
  function automatic void build(string name);
    /*verilator no_inline_task*/
    case (name)
      "ucache_r1_straddle_loop": straddle_loop_program(120);
      "ucache_r6_valid_flip": straddle_loop_program(120);
      "ucache_r7_line_errors": straddle_loop_program(400, R7_INSTRUCTIONS);
      "ucache_flush_during_fill", "ucache_evict_during_fill": dense_program(12, 6, 2, 6);
      "ucache_long_blocks": dense_program(18, 4, 3, 12);
      "ucache_path_switch": tb.random_program(tb.make_mix(30, 10, 0, 85), 0);
      "ucache_random": begin
        bit paged = $urandom_range(1, 0);
        if ($urandom_range(1, 0))
          random_loop_program(paged, tb.make_mix($urandom_range(60, 10), $urandom_range(20, 4), $urandom_range(3, 0), 0),
                              6, 30, RANDOM_INSTRUCTIONS);
        else dense_program(12, 2, 6, 14);
        tb.inject_faults($urandom_range(20, 0), 1, 1, 1, 1, 20, 1, 1);
      end
      "high_address": high_pc_program(12);
      default: ;
    endcase
  endfunction

  // Waits that end early once the run is over
  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && !tb.backend.done && error_count == 0;
  endfunction

  task automatic wait_position(int position);
    /*verilator no_inline_task*/
    while (running() && tb.backend.committed_position < position) @(posedge clk);
  endtask

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) if (running()) @(posedge clk);
  endtask

  // Wait until the fill has written no line for the given number of cycles, because a refill
  // that still rewrites the loop's lines would overwrite an injected error before a lookup reads it
  task automatic wait_fill_quiet(int cycles);
    /*verilator no_inline_task*/
    int quiet = 0;
    for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running() && quiet < cycles; wait_cycle++) begin
      @(posedge clk);
      quiet = tb.dut.u_uop_cache.fill_write ? 0 : quiet + 1;
    end
  endtask

  task automatic flush_now(bit cache_flush);
    /*verilator no_inline_task*/
    directed_flush_cache = cache_flush;
    directed_flush_pending = 1;
    while (running() && directed_flush_pending) @(posedge clk);
  endtask

  task automatic notice_now(logic [PA_WIDTH-1:0] line, bit flush_after);
    /*verilator no_inline_task*/
    int unsigned count_before = directed_notices;
    directed_notice_paddr = {line[PA_WIDTH-1:6], 6'b0};
    directed_notice_flush = flush_after;
    directed_notice_pending = 1;
    while (running() && directed_notices == count_before) @(posedge clk);
  endtask

  // Wait for a detected error after an injection
  task automatic wait_detection(logic [PERF_COUNTER_WIDTH-1:0] count_before, output bit seen);
    /*verilator no_inline_task*/
    seen = 0;
    for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running(); wait_cycle++) begin
      @(posedge clk);
      if (tb.probe.detected_errors != count_before) begin
        seen = 1;
        return;
      end
    end
  endtask

  // Review case R1: decode, cache, eviction of the continuation line, error in it
  task automatic straddle_loop_events();
    /*verilator no_inline_task*/
    snapshot_t start_point, decoded, cached, evicted, planted;
    logic [PC_WIDTH-1:0] line = loop_window + 32;
    int set, way;
    bit seen;
    start_point = snap();
    $display("progress: loop at %h, straddling load at %h, %0d instructions a pass, %0d passes", loop_start,
             load_pc, loop_length, iterations);
    wait_position(2 * loop_length);
    decoded = snap();
    report_phase("decode", start_point, decoded);
    wait_position(40 * loop_length);
    cached = snap();
    report_phase("cache", decoded, cached);
    phase_cache_grew = cached.cache_count != decoded.cache_count;
    if (!running()) return;

    $display("progress: eviction notice for line %h with its bytes rewritten (%0d instructions)", line,
             patch_range(line, line + 64, 100, notice_patches));
    notice_now(pa_of(line), 1);
    wait_position(80 * loop_length);
    evicted = snap();
    report_phase("evicted", cached, evicted);
    if (!running()) return;

    // Flip a bit of the line that a lookup of the loop reads after the straddling load
    continuation_found = tb.probe.find_continuation(loop_window, set, way);
    if (!continuation_found)
      $display("progress: no valid straddling line of window %h with its continuation at %h", loop_window, line + 2);
    if (continuation_found) begin
      int bit_index = $urandom_range(tb.probe.line_bits() - 1, 0);
      $display("progress: flip of bit %0d of the line in set %0d way %0d", bit_index, set, way);
      injections++;
      tb.probe.flip_line_bit(set, way, bit_index);
      wait_detection(evicted.detected, seen);
      if (seen) injections_detected++;
    end
    wait_position(iterations * loop_length);
    planted = snap();
    report_phase("error planted", evicted, planted);
  endtask

  // Review case R6: a valid flop set again after a flush that follows rewritten code
  task automatic valid_flip_events();
    snapshot_t before_flush, after_flip;
    int set, way, copy;
    wait_position(30 * loop_length);
    before_flush = snap();
    if (!running()) return;
    if (!tb.probe.find_line(loop_start, set, way)) begin
      fail($sformatf("no valid micro-op cache line holds the hot loop at %h", loop_start));
      return;
    end
    $display("progress: loop at %h held in set %0d way %0d; rewriting %0d instructions and flushing with cache_flush",
             loop_start, set, way, patch_range(loop_start, loop_start + 64, 100, flush_patches));
    flush_now(1'b1);

    // The flush clears the valid flops at the end of the redirect cycle. The upset comes one cycle
    // later, because the cache's checker asserts that every flop is clear in the cycle after a flush.
    do @(negedge clk); while (rst_n && tb.backend.cycle < tb.backend.directed_flush_cycle + 2);
    copy = $urandom_range(1, 0);
    detected_before_flip = tb.probe.detected_errors;
    if (tb.probe.valid_flop(set, way, 0) || tb.probe.valid_flop(set, way, 1))
      fail($sformatf("a valid flop of set %0d way %0d is still set two cycles after the flush", set, way));
    tb.probe.set_valid_flop(set, way, copy, 1'b1);
    valid_flip_done = 1;
    $display("progress: valid flop %0d of set %0d way %0d set to 1 in the second cycle after the flush redirect",
             copy, set, way);
    wait_position(iterations * loop_length);
    after_flip = snap();
    report_phase("after flip", before_flush, after_flip);
  endtask

  // Error pattern over a field of the given width: 1 to 3 scattered bits or a burst of 2 to 24
  function automatic void draw_pattern(int width, output int bits[$], output string kind);
    /*verilator no_inline_task*/
    int choice;
    choice = $urandom_range(3, 0);
    bits.delete();
    if (choice < 3) begin
      while (bits.size() < choice + 1) begin
        int candidate;
        candidate = $urandom_range(width - 1, 0);
        if (!(candidate inside {bits})) bits.push_back(candidate);
      end
      kind = $sformatf("%0d-bit", choice + 1);
    end else begin
      int length, first;
      length = $urandom_range(width < 24 ? width : 24, 2);
      first = $urandom_range(width - length, 0);
      for (int offset = 0; offset < length; offset++) bits.push_back(first + offset);
      kind = $sformatf("burst of %0d", length);
    end
  endfunction

  // Review case R7: errors of every listed weight in lines and tags of a hot loop
  task automatic cache_error_events(int count);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] lookups[2];
    lookups[0] = loop_start;
    lookups[1] = loop_window + 34;
    wait_position(10 * loop_length);
    for (int injection = 0; injection < count && running(); injection++) begin
      int set, way, bits[$];
      bit in_tag, seen;
      string kind;
      logic [PERF_COUNTER_WIDTH-1:0] count_before;
      logic [PERF_COUNTER_WIDTH-1:0] cache_before;

      // Wait for the loop to hit again
      cache_before = tb.probe.cache_count;
      for (int wait_cycle = 0; wait_cycle < DETECT_WAIT && running() && tb.probe.cache_count == cache_before; wait_cycle++)
        @(posedge clk);
      wait_cycles($urandom_range(60, 20));
      wait_fill_quiet(FILL_QUIET);
      if (!running()) return;
      if (!tb.probe.find_line(lookups[injection % 2], set, way) && !tb.probe.find_line(lookups[1 - injection % 2], set, way)) begin
        fail($sformatf("injection %0d: no valid line holds the loop at %h or %h", injection, lookups[0], lookups[1]));
        return;
      end
      in_tag = injection % 3 == 2;
      draw_pattern(in_tag ? tb.probe.tag_bits() : tb.probe.line_bits(), bits, kind);
      kind = {kind, in_tag ? " in a tag" : " in a line"};
      count_before = tb.probe.detected_errors;
      foreach (bits[i]) begin
        if (in_tag) tb.probe.flip_tag_bit(set, way, bits[i]);
        else tb.probe.flip_line_bit(set, way, bits[i]);
      end
      injections++;
      injection_kinds[kind] = injection_kinds.exists(kind) ? injection_kinds[kind] + 1 : 1;
      wait_detection(count_before, seen);
      if (seen) injections_detected++;
      else
        fail($sformatf("injection %0d: %s of set %0d way %0d (bits %p) not counted as a detected error within %0d cycles",
                       injection, kind, set, way, bits, DETECT_WAIT));
      if (tb.backend.verbose || !seen)
        $display("progress: injection %0d, %s, set %0d way %0d, detected %0d", injection, kind, set, way, seen);
    end
    $display("progress: %0d injections, %0d detected", injections, injections_detected);
  endtask

  // Virtual line of a physical window through the generator's page map
  function automatic bit virtual_line(logic [PA_WIDTH-1:0] window, output logic [PC_WIDTH-1:0] line);
    /*verilator no_inline_task*/
    line = {window[PA_WIDTH-1:6], 6'b0};
    if (!paging) return 1;
    foreach (page_of[vpn]) begin
      if (page_of[vpn] == window[PA_WIDTH-1:PAGE_OFFSET_WIDTH]) begin
        line = {vpn, window[PAGE_OFFSET_WIDTH-1:6], 6'b0};
        return 1;
      end
    end
    return 0;
  endfunction

  // A flush with cache_flush, or a notice for the line, while the decode path delivers a new window
  task automatic fill_race_events(bit notice, int permille, int gap_low = 40, int gap_high = 200);
    /*verilator no_inline_task*/
    longint unsigned seen_answers = tb.l1i.answers;
    while (running()) begin
      logic [PA_WIDTH-1:0] window;
      logic [PC_WIDTH-1:0] line;
      logic [PERF_COUNTER_WIDTH-1:0] decode_before;
      @(posedge clk);
      if (tb.l1i.answers == seen_answers) continue;
      seen_answers = tb.l1i.answers;
      if ($urandom_range(999, 0) >= permille) continue;
      window = tb.l1i.last_answer_paddr;
      decode_before = tb.probe.decode_count;
      for (int wait_cycle = 0; wait_cycle < 40 && running() && tb.probe.decode_count == decode_before; wait_cycle++)
        @(posedge clk);
      if (tb.probe.decode_count == decode_before) continue;
      wait_cycles($urandom_range(3, 0));
      if (!running()) return;
      if (!virtual_line(window, line)) continue;
      if (notice) begin
        void'(patch_range(line, line + 64, patch_percent, notice_patches));
        notice_now(window, 1'b0);
        wait_cycles($urandom_range(30, 0));
        flush_now(1'b0);
        fill_notices++;
      end else begin
        void'(patch_range(line, line + 64, patch_percent, flush_patches));
        flush_now(1'b1);
        fill_flushes++;
      end
      wait_cycles($urandom_range(gap_high, gap_low));
      seen_answers = tb.l1i.answers;
    end
  endtask

  // Flushes right at a switch between the two paths
  task automatic switch_flush_events(int gap_low = 0, int gap_high = 0);
    /*verilator no_inline_task*/
    while (running()) begin
      @(posedge clk);
      if (!switch_now || $urandom_range(99, 0) >= switch_flush_percent) continue;
      wait_cycles($urandom_range(4, 0));
      flush_now(1'($urandom));
      switch_flushes++;
      if (gap_high > 0) wait_cycles($urandom_range(gap_high, gap_low));
    end
  endtask

  // Eviction notices for lines of the running code, with rewritten bytes, in random traffic
  task automatic code_evict_events(int gap_low = 0, int gap_high = 0);
    /*verilator no_inline_task*/
    while (running()) begin
      logic [PC_WIDTH-1:0] line;
      @(posedge clk);
      if ($urandom_range(999, 0) >= code_evict_permille) continue;
      line = tb.backend.expect_pc & ~40'h3f;
      if (!fetchable(line)) continue;
      void'(patch_range(line, line + 64, patch_percent, notice_patches));
      notice_now(pa_of(line), 1'($urandom));
      fill_notices++;
      if (gap_high > 0) wait_cycles($urandom_range(gap_high, gap_low));
    end
  endtask

  // Late phase of the mixed traffic: take the share, then let the safe-state pin toggle and the
  // background APB traffic write every register
  task automatic late_phase_events();
    /*verilator no_inline_task*/
    snapshot_t start_point = snap();
    wait_position(trace.size() * LATE_PHASE_PERCENT / 100);
    if (!running()) return;
    before_late = snap();
    late_phase_started = 1;
    report_phase("before the late phase", start_point, before_late);
    safe_pin_permille = late_pin_permille;
    apb_spare_controls = 0;
    $display("progress: late phase from trace position %0d, safe-state pin %0d/1000, APB writes to every register",
             before_late.position, safe_pin_permille);
  endtask

  function automatic real late_share();
    /*verilator no_inline_task*/
    int unsigned total = before_late.decode_count + before_late.cache_count;
    return total > 0 ? 100.0 * real'(before_late.cache_count) / real'(total) : 0.0;
  endfunction

  // Mid-run events of each test
  task automatic run_events(string name);
    case (name)
      "ucache_r1_straddle_loop": straddle_loop_events();
      "ucache_r6_valid_flip": valid_flip_events();
      "ucache_r7_line_errors": cache_error_events(48);
      "ucache_flush_during_fill": begin
        patch_percent = 50;
        fill_race_events(0, 300);
      end
      "ucache_evict_during_fill": begin
        patch_percent = 60;
        fill_race_events(1, 300);
      end
      "ucache_path_switch": switch_flush_events();
      "ucache_random": begin
        // A safe-state pin rate given as a plusarg also waits for the late phase
        if (safe_pin_permille != 0) late_pin_permille = safe_pin_permille;
        safe_pin_permille = 0;
        fork
          switch_flush_events(200, 600);
          code_evict_events(100, 300);
          fill_race_events(0, fill_flush_permille, 200, 600);
          late_phase_events();
        join
      end
      default: ;
    endcase
  endtask

  // End-of-test requirements
  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    case (name)
      "ucache_r1_straddle_loop": begin
        require(phase_cache_grew, "the micro-op cache delivered the loop after its first passes");
        require(directed_notices == 1, "the eviction notice for the continuation line was taken");
        require(continuation_found, "a valid micro-op cache line holds the continuation after the straddle");
        require(injections_detected == injections && injections > 0, "the planted error was counted as detected");
      end
      "ucache_r6_valid_flip": begin
        require(valid_flip_done, "a valid flop was set after the flush");
        require(tb.probe.detected_errors - detected_before_flip == 1,
                $sformatf("detected-error count rose by exactly one after the flip (rose by %0d)",
                          tb.probe.detected_errors - detected_before_flip));
      end
      "ucache_r7_line_errors": begin
        require(injections >= 48, "every planned injection was made");
        foreach (injection_kinds[kind]) $display("injections: %0d x %s", injection_kinds[kind], kind);
      end
      "ucache_flush_during_fill": require(fill_flushes >= 10, "at least 10 flushes with cache_flush while a new window was delivered");
      "ucache_evict_during_fill": require(fill_notices >= 10, "at least 10 eviction notices for a line while it was delivered");
      "ucache_long_blocks": begin
        for (int uops = 7; uops <= 16; uops++)
          require(dense_window_uops[uops] > 0, $sformatf("a window of %0d uops laid out", uops));
        require(tb.probe.cache_count > 0, "the micro-op cache delivered uops");
      end
      "ucache_path_switch": begin
        require(path_switches[0] > 0 && path_switches[1] > 0, "path switches in both directions");
        require(redirects_near_switch[0] > 0 && redirects_near_switch[1] > 0,
                "back-end redirects within 8 cycles of a switch in both directions");
      end
      "ucache_random": begin
        require(late_phase_started, "the run reached its late phase");
        require(path_switches[0] > 0 && path_switches[1] > 0, "path switches in both directions");
        require(late_share() >= RANDOM_CACHE_PERCENT,
                $sformatf("cache share %.1f%% up to trace position %0d, at least %0d%% required", late_share(),
                          before_late.position, RANDOM_CACHE_PERCENT));
      end
      "high_address": begin
        require(itlb_high_requests > 0, "iTLB requests with address bit 39 set");
        require(l1i_high_requests > 0, "L1I requests with address bit 39 set");
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    $display("micro-op cache events: %0d directed flushes, %0d directed notices, %0d rewritten instructions, %0d old uops accepted before a redirect",
             directed_flushes, directed_notices, patched_instructions, stale_accepted);
    $display("path switches: %0d decode to cache, %0d cache to decode, redirects within 8 cycles %0d and %0d, %0d flushes at a switch",
             path_switches[0], path_switches[1], redirects_near_switch[0], redirects_near_switch[1], switch_flushes);
    if (injections > 0) $display("injections: %0d made, %0d detected", injections, injections_detected);
    if (itlb_high_requests > 0 || l1i_high_requests > 0)
      $display("requests with bit 39 set: %0d of %0d iTLB, %0d L1I", itlb_high_requests, itlb_requests, l1i_high_requests);
  endfunction

endmodule
