// Cycle accounting at the rename port

module kh_cycle_probe
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  // Classes in report order
  typedef enum int {
    CYCLE_FULL,
    CYCLE_PARTIAL,
    CYCLE_REDIRECT_WAIT,
    CYCLE_REFILL_BACKEND,
    CYCLE_REFILL_DECODER,
    CYCLE_OVERRIDE,
    CYCLE_DECODE_PATH,
    CYCLE_PATH_SWITCH,
    CYCLE_FTQ_FULL,
    CYCLE_CACHE_SUPPLY,
    CYCLE_AFTER_LAST,
    CYCLE_PENDING,
    CYCLE_CLASSES
  } cycle_class_e;

  localparam string CLASS_NAMES[CYCLE_CLASSES] = '{
      "full", "partial", "redirect_wait", "refill_backend", "refill_decoder", "override", "decode_path",
      "path_switch", "ftq_full", "cache_supply", "after_last", "unattributed"};

  // Router decision of the block routed in a cycle
  typedef enum logic [2:0] {
    ROUTE_NONE,
    ROUTE_CACHE,
    ROUTE_CACHE_REMAINDER,
    ROUTE_MISS,
    ROUTE_OTHER_START,
    ROUTE_CONTINUATION_HIT,
    ROUTE_CONTINUATION_MISS,
    ROUTE_FAULT
  } route_e;

  localparam string ROUTE_NAMES[8] = '{
      "none", "cache", "cache_remainder", "miss", "other_start", "continuation_hit", "continuation_miss", "fault"};

  // One record a cycle, at index run_cycles - 1
  typedef struct packed {
    cycle_class_e cycle_class;
    logic         backend_redirect;
    logic         decoder_redirect;
    logic         override_p1;
    logic         override_p2;
    logic         p2_guess_hit;
    logic         p2_guess_miss;
    logic         ftq_full;
    logic         ended_by_decode;
    route_e       route;
    logic [2:0]   uops;
  } cycle_record_t;

  cycle_record_t history[$];

  // Bubbles that the prediction pipeline took before the next block it wrote
  typedef struct packed {
    logic override;
    logic ftq_full;
  } block_tags_t;

  block_tags_t tags[FTQ_DEPTH];
  block_tags_t pending_tags;

  // Path of each uop in the delivery queue, oldest first
  segment_path_e queue_paths[$];
  int unsigned tracking_errors;

  typedef enum int {
    REFILL_NONE,
    REFILL_BACKEND,
    REFILL_DECODER
  } refill_e;

  // Redirect-to-rename latencies: from the redirect cycle to the cycle rename takes the target's uop
  typedef enum int {
    LATENCY_MISPREDICT,
    LATENCY_FLUSH,
    LATENCY_DECODER
  } latency_kind_e;

  typedef struct {
    latency_kind_e       kind;
    logic [PC_WIDTH-1:0] target;
    bit                  cache_flush;
    segment_path_e       path;
    int                  cycles;
  } latency_t;

  latency_t latencies[$];
  latency_t open_latency;
  bit latency_open;
  int latency_start;
  int unsigned latencies_cut;

  refill_e refill;
  int refill_start;
  int gap_start;
  bit have_last;
  segment_path_e last_path;
  logic [FTQ_INDEX_WIDTH-1:0] last_ftq_index;

  // Close the open gap with one class
  function automatic void close_gap(cycle_class_e cycle_class, bit by_decode = 1'b0);
    /*verilator no_inline_task*/
    if (gap_start < 0) return;
    for (int index = gap_start; index < history.size(); index++) begin
      history[index].cycle_class = cycle_class;
      history[index].ended_by_decode = by_decode;
    end
    gap_start = -1;
  endfunction

  // Gap ended by a correct-path uop, by the path and the block that ended it
  function automatic cycle_class_e gap_cause(segment_path_e path, logic [FTQ_INDEX_WIDTH-1:0] ftq_index);
    /*verilator no_inline_task*/
    bit first_of_block;
    first_of_block = !have_last || ftq_index != last_ftq_index;
    if (have_last && path != last_path) return CYCLE_PATH_SWITCH;
    if (path == PATH_DECODE) return CYCLE_DECODE_PATH;
    if (first_of_block && tags[ftq_index].override) return CYCLE_OVERRIDE;
    if (first_of_block && tags[ftq_index].ftq_full) return CYCLE_FTQ_FULL;
    return CYCLE_CACHE_SUPPLY;
  endfunction

  // Prediction pipeline events of the cycle
  logic override_p1_taken;
  logic override_p2_taken;
  logic ftq_full_stall;
  logic block_written;

  assign override_p2_taken = tb.dut.u_bpu.override_p2 && tb.dut.u_bpu.pipeline_advance && !tb.dut.u_bpu.restart_squash;
  assign override_p1_taken = tb.dut.u_bpu.override_p1 && tb.dut.u_bpu.pipeline_advance
      && !tb.dut.u_bpu.restart_squash && !tb.dut.u_bpu.override_p2;
  assign ftq_full_stall = tb.dut.u_bpu.valid_p3 && !tb.dut.ftq_bpu_ready;

  // Compare P2's block with the guess that it carried
  logic p2_equals_guess;

  assign p2_equals_guess = tb.dut.u_bpu.formed_p2.end_halfword == tb.dut.u_bpu.guess_p2.end_halfword
      && tb.dut.u_bpu.formed_p2.block.next_pc == tb.dut.u_bpu.guess_p2.next_pc
      && tb.dut.u_bpu.formed_p2.history == tb.dut.u_bpu.guess_p2.history;
  assign block_written = tb.dut.bpu_ftq_write_valid_p3 && tb.dut.ftq_bpu_ready && !tb.dut.ftq_bpu_restart_valid;

  // Which rule routed the head block
  function automatic route_e route_kind();
    /*verilator no_inline_task*/
    uop_cache_result_t result;
    logic hit_at_start;
    if (!tb.dut.u_fetch.route_fire) return ROUTE_NONE;
    result = tb.dut.ucache_fetch_result;
    hit_at_start = result.hit && result.lookup_pc == tb.dut.u_fetch.required_start;
    if (tb.dut.u_fetch.route_block.block.target_fault != TARGET_FAULT_NONE) return ROUTE_FAULT;
    if (tb.dut.u_fetch.route_continues) return hit_at_start ? ROUTE_CONTINUATION_HIT : ROUTE_CONTINUATION_MISS;
    if (tb.dut.u_fetch.take_cache) return tb.dut.u_fetch.take_decode ? ROUTE_CACHE_REMAINDER : ROUTE_CACHE;
    return result.hit ? ROUTE_OTHER_START : ROUTE_MISS;
  endfunction

  // Classify the cycle that the backend has just sampled
  function automatic void account();
    /*verilator no_inline_task*/
    cycle_record_t record;
    int unsigned correct;
    squash_t squash;
    bit decoder_squash;

    correct = tb.backend.cycle_correct_lanes;
    squash = tb.dut.u_deliver.squash;
    decoder_squash = squash.valid && !squash.from_backend;

    record = '0;
    record.cycle_class = CYCLE_PENDING;
    record.backend_redirect = tb.backend.cycle_redirect;
    record.decoder_redirect = decoder_squash;
    record.override_p1 = override_p1_taken;
    record.override_p2 = override_p2_taken;
    record.p2_guess_hit = override_p2_taken && p2_equals_guess && tb.dut.u_bpu.guess_p2.hit;
    record.p2_guess_miss = override_p2_taken && p2_equals_guess && !tb.dut.u_bpu.guess_p2.hit;
    record.ftq_full = ftq_full_stall;
    record.uops = 3'(correct);
    record.route = route_kind();

    if (correct > 0) begin
      segment_path_e path;
      uop_t first_uop;
      first_uop = tb.dut.ifu_rename_uop[0];
      path = queue_paths.size() > 0 ? queue_paths[0] : PATH_DECODE;
      if (latency_open) begin
        open_latency.path = path;
        open_latency.cycles = history.size() - latency_start;
        if (first_uop.pc == open_latency.target) latencies.push_back(open_latency);
        else latencies_cut++;
        latency_open = 0;
      end
      if (queue_paths.size() < correct) tracking_errors++;
      close_gap(gap_cause(path, first_uop.ftq_index), path == PATH_DECODE);
      if (refill != REFILL_NONE) begin
        for (int index = refill_start; index < history.size(); index++) history[index].ended_by_decode = path == PATH_DECODE;
      end
      record.cycle_class = correct >= RENAME_WIDTH ? CYCLE_FULL : CYCLE_PARTIAL;
      have_last = 1;
      last_path = queue_paths.size() >= correct ? queue_paths[correct-1] : path;
      last_ftq_index = tb.dut.ifu_rename_uop[correct-1].ftq_index;
      refill = REFILL_NONE;
    end else if (tb.backend.cycle_after_last) begin
      close_gap(CYCLE_AFTER_LAST);
      record.cycle_class = CYCLE_AFTER_LAST;
    end else if (tb.backend.cycle_redirect) begin
      close_gap(CYCLE_REFILL_BACKEND);
      record.cycle_class = CYCLE_REFILL_BACKEND;
    end else if (tb.backend.cycle_waits_redirect) begin
      record.cycle_class = CYCLE_REDIRECT_WAIT;
    end else if (refill == REFILL_BACKEND) begin
      record.cycle_class = CYCLE_REFILL_BACKEND;
    end else if (refill == REFILL_DECODER || decoder_squash) begin
      close_gap(CYCLE_REFILL_DECODER);
      record.cycle_class = CYCLE_REFILL_DECODER;
    end else if (gap_start < 0) begin
      gap_start = history.size();
    end
    history.push_back(record);
    if (history.size() != run_cycles) tracking_errors++;

    // A redirect opens a latency, and a newer one replaces it
    if (tb.backend.cycle_redirect) begin
      backend_redirect_t redirect;
      redirect = tb.be_ifu_redirect;
      if (latency_open) latencies_cut++;
      latency_open = 1;
      latency_start = history.size() - 1;
      open_latency.kind = redirect.kind == REDIRECT_MISPREDICT ? LATENCY_MISPREDICT : LATENCY_FLUSH;
      open_latency.target = redirect.target;
      open_latency.cache_flush = redirect.cache_flush;
    end else if (decoder_squash && !latency_open) begin
      latency_open = 1;
      latency_start = history.size() - 1;
      open_latency.kind = LATENCY_DECODER;
      open_latency.target = squash.target;
      open_latency.cache_flush = 0;
    end

    // Refill after a redirect lasts until the next correct-path uop
    if (tb.backend.cycle_redirect) begin
      if (refill != REFILL_BACKEND) refill_start = history.size() - 1;
      refill = REFILL_BACKEND;
      have_last = 0;
    end else if (decoder_squash && refill == REFILL_NONE) begin
      refill = REFILL_DECODER;
      refill_start = history.size() - 1;
    end

    // Tags of the next block written
    if (tb.dut.u_bpu.restart_squash) pending_tags = '0;
    else begin
      if (override_p1_taken || override_p2_taken) pending_tags.override = 1'b1;
      if (ftq_full_stall) pending_tags.ftq_full = 1'b1;
    end
    if (block_written) begin
      tags[tb.dut.u_ftq.enqueue_index] = pending_tags;
      pending_tags = '0;
    end

    // Delivery queue: this cycle's pops, then a back-end clear or this cycle's writes
    for (int lane = 0; lane < int'(tb.dut.u_deliver.delivery_pop_count); lane++) begin
      if (queue_paths.size() == 0) begin
        tracking_errors++;
        break;
      end
      void'(queue_paths.pop_front());
    end
    if (squash.valid && squash.from_backend) queue_paths.delete();
    else if (tb.dut.u_deliver.check_fire_c) begin
      for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
        if (tb.dut.u_deliver.check_accept_c[lane]) queue_paths.push_back(tb.dut.u_deliver.check_uop_c[lane].path);
      end
    end
  endfunction

  initial begin
    refill = REFILL_NONE;
    refill_start = 0;
    gap_start = -1;
    pending_tags = '0;
    foreach (tags[index]) tags[index] = '0;
  end

  always @(negedge rst_n) begin
    queue_paths.delete();
    latency_open = 0;
    refill = REFILL_NONE;
    have_last = 0;
    close_gap(CYCLE_AFTER_LAST);
    pending_tags = '0;
  end

  always @(tb.backend.cycle_sampled) account();

  // Totals of the cycles after run_cycles was first, up to and including last
  function automatic void print_classes(string label, longint unsigned first, longint unsigned last);
    /*verilator no_inline_task*/
    int unsigned counts[CYCLE_CLASSES];
    int unsigned backend_redirects, decoder_redirects, overrides_p1, overrides_p2, full_cycles;
    int unsigned refill_decode_cycles, switch_decode_cycles, override_pairs;
    int unsigned pairs_guess_hit, pairs_guess_miss;
    int unsigned routes[8];
    longint unsigned uops;
    string line;
    backend_redirects = 0;
    decoder_redirects = 0;
    overrides_p1 = 0;
    overrides_p2 = 0;
    full_cycles = 0;
    refill_decode_cycles = 0;
    switch_decode_cycles = 0;
    override_pairs = 0;
    pairs_guess_hit = 0;
    pairs_guess_miss = 0;
    foreach (routes[kind]) routes[kind] = 0;
    uops = 0;
    foreach (counts[index]) counts[index] = 0;
    for (int index = first; index < last && index < history.size(); index++) begin
      counts[history[index].cycle_class]++;
      backend_redirects += history[index].backend_redirect;
      decoder_redirects += history[index].decoder_redirect;
      overrides_p1 += history[index].override_p1;
      overrides_p2 += history[index].override_p2;
      full_cycles += history[index].ftq_full;
      uops += history[index].uops;
      if (history[index].ended_by_decode && history[index].cycle_class == CYCLE_REFILL_BACKEND) refill_decode_cycles++;
      if (history[index].ended_by_decode && history[index].cycle_class == CYCLE_PATH_SWITCH) switch_decode_cycles++;
      if (index > 0 && history[index].override_p2 && history[index-1].override_p1) begin
        override_pairs++;
        pairs_guess_hit += history[index].p2_guess_hit;
        pairs_guess_miss += history[index].p2_guess_miss;
      end
      routes[history[index].route]++;
    end
    if (first >= last || last > history.size()) tracking_errors++;
    line = $sformatf("cycle classes: %s cycles=%0d", label, last - first);
    foreach (counts[index]) line = {line, $sformatf(" %s=%0d", CLASS_NAMES[index], counts[index])};
    $display("%s tracking_errors=%0d", line, tracking_errors);
    $display("cycle events: %s uops=%0d backend_redirects=%0d decoder_redirects=%0d p1_overrides=%0d p2_overrides=%0d p2_after_p1=%0d p2_after_p1_guess_hit=%0d p2_after_p1_guess_miss=%0d ftq_full_stalls=%0d refill_backend_to_decode=%0d path_switch_to_decode=%0d",
             label, uops, backend_redirects, decoder_redirects, overrides_p1, overrides_p2, override_pairs,
             pairs_guess_hit, pairs_guess_miss,
             full_cycles, refill_decode_cycles, switch_decode_cycles);
    line = $sformatf("routed blocks: %s", label);
    for (int kind = 1; kind < 8; kind++) line = {line, $sformatf(" %s=%0d", ROUTE_NAMES[kind], routes[kind])};
    $display("%s", line);
  endfunction

endmodule
