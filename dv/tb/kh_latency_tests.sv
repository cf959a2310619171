// Redirect-to-rename latency test

module kh_latency_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] LATENCY_BASE = 40'h00_8004_0000;
  localparam int unsigned PLAIN_STAGES = 8;
  localparam int unsigned STAGES = PLAIN_STAGES + 2;
  localparam int unsigned STAGE_BYTES = 128;
  localparam int unsigned OFFSETS[4] = '{0, 3, 8, 15};
  localparam int unsigned STRADDLE_MINIMUM = 4;

  // Bounds in cycles; a bound of zero leaves that figure unchecked
  int unsigned hit_bound;
  int unsigned decoder_bound;
  int unsigned decode_bound;
  int unsigned straddle_bound;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name == "redirect_latency";
  endfunction

  bit landing[logic [PC_WIDTH-1:0]];
  bit straddler[logic [PC_WIDTH-1:0]];

  // Land the last two stages on a 32-bit instruction at halfword 15, which ends in the next window
  function automatic bit stage_straddles(int stage);
    /*verilator no_inline_task*/
    return stage >= PLAIN_STAGES;
  endfunction

  function automatic int unsigned stage_offset(int stage);
    /*verilator no_inline_task*/
    return stage_straddles(stage) ? 15 : OFFSETS[stage % 4];
  endfunction

  // Knobs: rename always ready, iTLB and L1I at latency 1 and always ready, flushes from run_events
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
    flush_permille = 0;
    commit_latency = 6;
    tb.trace_length = 20000;
    return 1;
  endfunction

  // Stages of a ring: each lands at one offset, ends in a random branch whose fall-through lies at
  // the next offset, and jumps on from the fall-through to the next stage's landing
  function automatic void build(string name);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] landings[STAGES];
    logic [PC_WIDTH-1:0] jumps[STAGES];
    if (!is_test(name)) return;
    region_low = LATENCY_BASE;
    for (int stage = 0; stage < STAGES; stage++) begin
      landings[stage] = LATENCY_BASE + STAGE_BYTES * stage + 2 * stage_offset(stage);
      landing[landings[stage]] = 1;
    end

    for (int stage = 0; stage < STAGES; stage++) begin
      logic [PC_WIDTH-1:0] pc, branch, next_landing;
      int next_stage;
      next_stage = (stage + 1) % STAGES;
      next_landing = landings[next_stage];
      branch = LATENCY_BASE + STAGE_BYTES * stage + 64 + 2 * stage_offset(next_stage) - 2;

      // Fill the landing up to the branch
      pc = landings[stage];
      if (stage_straddles(stage)) begin
        add_slot(pc, 32'h0000_0013, SLOT_PLAIN);
        straddler[pc] = 1;
        pc += 4;
      end
      for (; pc < branch; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      if (stage + 1 < STAGES)
        add_slot(branch, {16'h0, enc_cbranch(1'b0, 0, int'(next_landing - branch))}, SLOT_PLAIN);
      else add_slot(branch, 32'h0001, SLOT_PLAIN);

      // Fill the fall-through up to the jump
      pc = branch + 2;
      if (stage_straddles(next_stage)) begin
        add_slot(pc, 32'h0000_0013, SLOT_PLAIN);
        straddler[pc] = 1;
        pc += 4;
      end
      for (; pc < branch + 8; pc += 2) add_slot(pc, 32'h0001, SLOT_PLAIN);
      jumps[stage] = branch + 8;
    end
    for (int stage = 0; stage < STAGES; stage++)
      add_slot(jumps[stage], enc_j(int'(landings[(stage + 1) % STAGES] - jumps[stage]), 0), SLOT_PLAIN);
    region_high = LATENCY_BASE + STAGE_BYTES * STAGES;
    walk(landings[0], tb.trace_length, 50);

    hit_bound = 8;
    decoder_bound = 0;
    decode_bound = 0;
    straddle_bound = 0;
    void'($value$plusargs("latency_bound=%d", hit_bound));
    void'($value$plusargs("decoder_latency_bound=%d", decoder_bound));
    void'($value$plusargs("decode_latency_bound=%d", decode_bound));
    void'($value$plusargs("straddle_latency_bound=%d", straddle_bound));
    $display("program: %0d stages landing at halfwords 0, 3, 8 and 15 and %0d on a straddler at halfword 15, %0d straddlers in all",
             PLAIN_STAGES, STAGES - PLAIN_STAGES, straddler.num());
    $display("program: bounds: micro-op cache hit %0d, decoder redirect %0d, decode path %0d, straddler on the decode path %0d (0 is unchecked)",
             hit_bound, decoder_bound, decode_bound, straddle_bound);
  endfunction

  // Flushes to a landing that waits to commit, so that the target starts a line in the micro-op
  // cache; one in four also empties the cache, which sends its target down the decode path
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    longint unsigned last_flush;
    if (!is_test(name)) return;
    last_flush = 0;
    while (rst_n && !tb.backend.done && error_count == 0) begin
      int oldest;
      @(posedge clk);
      oldest = tb.backend.committed_position;
      if (directed_flush_pending || oldest >= trace.size() || run_cycles < last_flush + 150) continue;
      if (landing.exists(trace[oldest]) && tb.backend.position > oldest + 2 && $urandom_range(99, 0) < 50) begin
        directed_flush_cache = $urandom_range(3, 0) == 0;
        directed_flush_pending = 1;
        last_flush = run_cycles;
      end
    end
  endtask

  // Smallest and largest latency of one group of redirects
  typedef struct {
    int unsigned count;
    int          low;
    int          high;
  } spread_t;

  function automatic spread_t spread(int kind, int offset, int path, bit straddles = 1'b0);
    /*verilator no_inline_task*/
    spread_t result;
    result.count = 0;
    result.low = 0;
    result.high = 0;
    foreach (tb.cycle_probe.latencies[i]) begin
      if (int'(tb.cycle_probe.latencies[i].kind) != kind || int'(tb.cycle_probe.latencies[i].path) != path) continue;
      if (straddler.exists(tb.cycle_probe.latencies[i].target) != straddles) continue;
      if (offset >= 0 && int'(tb.cycle_probe.latencies[i].target[4:1]) != offset) continue;
      if (result.count == 0 || tb.cycle_probe.latencies[i].cycles < result.low) result.low = tb.cycle_probe.latencies[i].cycles;
      if (result.count == 0 || tb.cycle_probe.latencies[i].cycles > result.high) result.high = tb.cycle_probe.latencies[i].cycles;
      result.count++;
    end
    return result;
  endfunction

  function automatic void check_bound(string label, spread_t figure, int unsigned bound);
    /*verilator no_inline_task*/
    $display("latency: %s redirects=%0d min=%0d max=%0d bound=%0d", label, figure.count, figure.low, figure.high, bound);
    if (bound > 0 && figure.count > 0 && figure.high > int'(bound))
      fail($sformatf("%s: redirect-to-rename latency of %0d cycles exceeds the bound of %0d", label, figure.high, bound));
  endfunction

  // Every figure printed, the micro-op cache hits checked against their bound
  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    string kinds[2] = '{"mispredict", "flush"};
    int unsigned straddled_decodes;
    if (!is_test(name)) return;

    // Report targets within their window
    foreach (kinds[kind]) begin
      foreach (OFFSETS[i]) begin
        spread_t figure;
        figure = spread(kind, OFFSETS[i], PATH_UOP_CACHE);
        require(figure.count > 0, $sformatf("a %s to halfword %0d whose target came from the micro-op cache", kinds[kind], OFFSETS[i]));
        check_bound($sformatf("%s to halfword %0d, micro-op cache hit", kinds[kind], OFFSETS[i]), figure, hit_bound);
      end
      check_bound($sformatf("%s to any halfword except straddlers, micro-op cache hit", kinds[kind]), spread(kind, -1, PATH_UOP_CACHE), hit_bound);
      check_bound($sformatf("%s to any halfword except straddlers, decode path", kinds[kind]), spread(kind, -1, PATH_DECODE), decode_bound);
    end
    check_bound("decoder redirect except to straddlers, micro-op cache hit", spread(2, -1, PATH_UOP_CACHE), decoder_bound);
    check_bound("decoder redirect except to straddlers, decode path", spread(2, -1, PATH_DECODE), decoder_bound);

    // Report targets that straddle into the next window
    foreach (kinds[kind]) begin
      spread_t figure;
      figure = spread(kind, 15, PATH_UOP_CACHE, 1'b1);
      require(figure.count > 0, $sformatf("a %s to a straddler whose target came from the micro-op cache", kinds[kind]));
      check_bound($sformatf("%s to a straddler at halfword 15, micro-op cache hit", kinds[kind]), figure, hit_bound);
      check_bound($sformatf("%s to a straddler at halfword 15, decode path", kinds[kind]), spread(kind, 15, PATH_DECODE, 1'b1), straddle_bound);
    end
    check_bound("decoder redirect to a straddler at halfword 15, micro-op cache hit", spread(2, 15, PATH_UOP_CACHE, 1'b1), decoder_bound);
    check_bound("decoder redirect to a straddler at halfword 15, decode path", spread(2, 15, PATH_DECODE, 1'b1), decoder_bound);

    // Require the redirects behind each figure
    require(spread(0, -1, PATH_DECODE).count + spread(1, -1, PATH_DECODE).count > 0,
            "a back-end redirect whose target came from the decode path");
    require(spread(2, -1, PATH_UOP_CACHE).count + spread(2, -1, PATH_DECODE).count > 0, "a decoder redirect");
    straddled_decodes = spread(0, 15, PATH_DECODE, 1'b1).count + spread(1, 15, PATH_DECODE, 1'b1).count;
    require(straddled_decodes >= STRADDLE_MINIMUM,
            $sformatf("%0d back-end redirects to a straddler through the decode path, at least %0d", straddled_decodes, STRADDLE_MINIMUM));
    $display("latency: %0d redirects measured, %0d cut short by a newer redirect or a stray first uop",
             tb.cycle_probe.latencies.size(), tb.cycle_probe.latencies_cut);
  endfunction

endmodule
