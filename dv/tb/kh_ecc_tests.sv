// Array protection and way retirement tests

module kh_ecc_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         sm_fault_valid,
    input logic         sm_fault_ready,
    input fault_event_t sm_fault,
    input logic         sm_fault_pending,
    input logic         sm_safe_state
);

  timeunit 1ns;
  timeprecision 1ps;

  // Arrays and fault sources, numbered as in the safety specification
  typedef enum int {
    ARRAY_UBTB, ARRAY_BTB, ARRAY_BIMODAL, ARRAY_TAGGED_1, ARRAY_TAGGED_2, ARRAY_TAGGED_3, ARRAY_TAGGED_4,
    ARRAY_ITC, ARRAY_RAS, ARRAY_UOP_TAG, ARRAY_UOP_LINE, ARRAYS
  } array_id_e;

  typedef enum int {
    FAULT_SOURCE_UBTB, FAULT_SOURCE_BTB, FAULT_SOURCE_BIMODAL, FAULT_SOURCE_TAGGED_1, FAULT_SOURCE_TAGGED_2,
    FAULT_SOURCE_TAGGED_3, FAULT_SOURCE_TAGGED_4, FAULT_SOURCE_ITC, FAULT_SOURCE_RAS, FAULT_SOURCE_UOP_TAG,
    FAULT_SOURCE_UOP_LINE, FAULT_SOURCE_ERROR_LIMIT, FAULT_SOURCE_RETIRE_LIMIT, FAULT_SOURCE_REQUEST,
    FAULT_SOURCE_PIN, FAULT_SOURCE_BIST_LATE, FAULT_SOURCES
  } fault_source_e;

  typedef enum int {SEVERITY_CORRECTED, SEVERITY_DETECTED, SEVERITY_RETIRED, SEVERITY_FATAL, SEVERITIES} fault_severity_e;

  localparam int unsigned RETIRE_WAYS = BTB_WAYS;
  localparam longint unsigned WAY_DECAY_PERIOD = 32768;

  // Register offsets of the register map
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAFE_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_STATUS_0 = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_STATUS_1 = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_COUNT = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAY_COUNT = 12'h038;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAY_LIMIT = 12'h03C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RETIRE = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RETIRE_LIMIT = 12'h044;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNCORRECTABLE_0 = 12'h048;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNCORRECTABLE_1 = 12'h04C;

  localparam logic [PC_WIDTH-1:0] CODE_BASE = 40'h00_8000_0000;
  // The loop branch's set lies in BTB bank 1, row 137, far from the first BIST slices
  localparam logic [PC_WIDTH-1:0] LOOP_START = CODE_BASE + 40'h3_4420;
  localparam int unsigned LOOP_WINDOWS = 5;
  localparam int unsigned LOOP_ROUND = 100;
  localparam int unsigned EXTEND_MARGIN = 3000;
  localparam int unsigned SCRUB_TIMEOUT = 4000;
  localparam int unsigned SETTLE_CYCLES = 600;
  localparam int unsigned FIND_TIMEOUT = 3000;
  localparam int unsigned UPSET_ROUNDS = 3;
  localparam int unsigned DEGRADED_SPACING = 10000;
  localparam int unsigned DEGRADED_INSTRUCTIONS = 160000;
  localparam logic [RETIRE_WAYS-1:0] DEGRADED_RETIRED = 4'b0101;
  localparam int unsigned SAMPLE_DEPTH = 256;
  localparam int unsigned SECDED_DATA = kh_ecc_pkg::SECDED_DATA_WIDTH;
  localparam int unsigned UOP_TAG_BITS = 83;
  localparam int unsigned UOP_LINE_BITS = 736;

  // Bit positions within a BTB way: two target bits, a Hamming check bit and the overall parity
  localparam int unsigned TARGET_BIT_LOW = 21 + 3;
  localparam int unsigned TARGET_BIT_HIGH = 21 + 10;
  localparam int unsigned HAMMING_BIT = SECDED_DATA + 2;
  localparam int unsigned PARITY_BIT = kh_ecc_pkg::SECDED_CODE_WIDTH - 1;

  typedef struct {
    logic [PC_WIDTH-1:0] start_pc;
    ghist_t              ghist;
  } sample_t;

  // One injected upset
  typedef struct {
    int                         array;
    int                         bank;
    int                         row;
    int                         bit_index;
    kh_ram_registry_pkg::word_t corrupted;
    logic [127:0]               flop_corrupted;
    string                      place;
  } upset_t;

  // Error counters and status as read through APB
  typedef struct {
    int unsigned  corrected;
    int unsigned  detected;
    logic [31:0]  way_count;
    logic [31:0]  status_0;
    logic [31:0]  status_1;
    logic [3:0]   retired;
    longint unsigned cycle;
  } counts_t;

  string test_name;
  string kernel_name;
  bit active;

  // Arrays through the registry
  kh_ram_registry_pkg::ram_handle btb_bank[BTB_BANKS];
  kh_ram_registry_pkg::ram_handle bimodal_bank[2];
  kh_ram_registry_pkg::ram_handle tagged_bank[TAGE_TABLES][2];
  kh_ram_registry_pkg::ram_handle itc_bank[2];
  kh_ram_registry_pkg::ram_handle uop_tag_ram[2][UOP_CACHE_WAYS];
  kh_ram_registry_pkg::ram_handle uop_line_ram[2];

  // Loop program
  logic [PC_WIDTH-1:0] branch_pc;
  bit extend_loop;

  // Kernel replays
  logic [PC_WIDTH-1:0] pass_trace[$];
  int passes;
  int target_passes;
  bit extend_passes;
  int measure_first;
  bit measure_started;
  bit measure_ended;
  longint unsigned measure_cycles[2];
  longint unsigned measure_uops[2];

  // Events of the measured stretch
  int unsigned window_mispredicts[8];
  int unsigned window_taken_branches;
  int unsigned window_btb_writes;
  logic [PERF_COUNTER_WIDTH-1:0] window_decode[2];
  logic [PERF_COUNTER_WIDTH-1:0] window_cache[2];
  logic [PERF_COUNTER_WIDTH-1:0] window_btb_drop[2];
  logic [PERF_COUNTER_WIDTH-1:0] window_btb_force[2];

  // Blocks written by P3, newest last
  sample_t samples[$];

  // Safety-manager port
  int unsigned events[FAULT_SOURCES][SEVERITIES];
  int unsigned events_total;
  bit safe_seen;
  longint unsigned safe_cycle;
  longint unsigned uops_at_safe;

  // Upset bookkeeping
  int unsigned injected[ARRAYS];
  int unsigned found[ARRAYS];
  int unsigned counted_twice;
  int unsigned episodes_done;
  int unsigned found_total;
  int unsigned degraded_upsets;
  int unsigned degraded_by_array[ARRAYS];
  logic [3:0] degraded_mask_read;
  bit degraded_mask_valid;
  bit degraded_no_retire;
  bit degraded_no_upsets;
  int unsigned steps_done;
  int unsigned steps_planned;

  // Flop-array upset under watch
  upset_t watch;
  bit watch_active;
  bit watch_due;
  longint unsigned watch_due_cycle;
  int unsigned due_count;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"ecc_btb_double", "ecc_btb_single", "ecc_retire_count", "ecc_retire_repeat",
                        "ecc_upsets", "ecc_degraded", "ecc_healthy"};
  endfunction

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && !tb.backend.done && error_count == 0;
  endfunction

  // Counters at one end of the measured stretch
  function automatic void sample_window(int edge_index);
    /*verilator no_inline_task*/
    window_decode[edge_index] = tb.probe.decode_count;
    window_cache[edge_index] = tb.probe.cache_count;
    window_btb_drop[edge_index] = PERF_COUNTER_WIDTH'(tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count);
    window_btb_force[edge_index] = PERF_COUNTER_WIDTH'(tb.dut.u_ftq.u_train.u_btb.btb_force_count);
  endfunction

  function automatic string array_name(int array);
    /*verilator no_inline_task*/
    array_id_e id;
    id = array_id_e'(array);
    return id.name();
  endfunction

  // Event, safe-state and block monitors
  always @(posedge clk) begin
    if (rst_n && active) begin
      if (sm_fault_valid === 1'b1 && sm_fault_ready === 1'b1) begin
        events[sm_fault.source][sm_fault.severity]++;
        events_total++;
        $display("progress: cycle %0d fault event source %0d severity %0d", run_cycles, sm_fault.source,
                 sm_fault.severity);
      end
      if (!safe_seen && sm_safe_state === 1'b1) begin
        safe_seen = 1;
        safe_cycle = run_cycles;
        uops_at_safe = committed_uops;
        $display("progress: cycle %0d safe state entered", run_cycles);
      end
      if (tb.dut.bpu_ftq_write_valid_p3 === 1'b1) begin
        sample_t sample;
        sample.start_pc = tb.dut.bpu_ftq_block_p3.start_pc;
        sample.ghist = tb.dut.bpu_ftq_meta_p3.ghist;
        samples.push_back(sample);
        if (samples.size() > SAMPLE_DEPTH) void'(samples.pop_front());
      end

      // Another round of the loop, or another pass of the kernel, while steps remain
      if (extend_loop && tb.backend.position + EXTEND_MARGIN >= trace.size())
        void'(append_loop(LOOP_START, LOOP_ROUND, '0));
      if (extend_passes && tb.backend.position + EXTEND_MARGIN >= trace.size()) add_pass();

      if (!measure_started && measure_first > 0 && tb.backend.committed_position >= measure_first) begin
        measure_started = 1;
        measure_cycles[0] = run_cycles;
        measure_uops[0] = committed_uops;
        sample_window(0);
      end
      if (measure_started && !measure_ended) begin
        if (tb.be_ifu_redirect_valid === 1'b1 && tb.be_ifu_redirect.kind == REDIRECT_MISPREDICT) begin
          window_mispredicts[tb.be_ifu_redirect.cfi]++;
          if (tb.be_ifu_redirect.cfi == CFI_BRANCH && tb.be_ifu_redirect.taken) window_taken_branches++;
        end
        if (tb.dut.u_ftq.ftq_bpu_btb_update_valid === 1'b1 && tb.dut.u_ftq.bpu_ftq_btb_update_ready === 1'b1)
          window_btb_writes++;
      end
      if (measure_started && !measure_ended && tb.backend.committed_position >= trace.size()) begin
        measure_ended = 1;
        measure_cycles[1] = run_cycles;
        measure_uops[1] = committed_uops;
        sample_window(1);
      end
    end
  end

  // A flop-array upset whose report the port rules make due: the return-stack top with odd parity as a
  // valid P2 block moves into P3 without a repair, or a uBTB entry whose tag a launched lookup matches
  // in a cycle without a P3 write. Sampled at the falling edge, when the cycle's inputs are settled.
  always @(negedge clk) begin
    if (rst_n && watch_active && !watch_due) begin
      if (watch.array == ARRAY_RAS) begin
        if (int'(tb.dut.u_bpu.u_ras.pointer_q) == watch.row
            && flop_entry(ARRAY_RAS, watch.row) == watch.flop_corrupted
            && tb.dut.u_bpu.u_ras.bpu_ras_update_valid_p2 === 1'b1
            && tb.dut.u_bpu.u_ras.bpu_ras_update_drop_p2 === 1'b0
            && tb.dut.u_bpu.u_ras.bpu_ras_repair_valid === 1'b0) begin
          watch_due = 1;
          watch_due_cycle = run_cycles;
        end
      end else if (watch.array == ARRAY_UBTB) begin
        ubtb_entry_t entry;
        entry = ubtb_entry_t'(flop_entry(ARRAY_UBTB, watch.row));
        if (flop_entry(ARRAY_UBTB, watch.row) == watch.flop_corrupted && entry.data.valid
            && tb.dut.u_bpu.u_ubtb.bpu_ubtb_lookup_valid_p0 === 1'b1
            && tb.dut.u_bpu.u_ubtb.bpu_ubtb_lookup_pc_p0[UBTB_TAG_WIDTH:1] == entry.data.tag
            && !(tb.dut.u_bpu.u_ubtb.bpu_ubtb_write_valid_p3 === 1'b1
                 && tb.dut.u_bpu.u_ubtb.bpu_ubtb_write_drop_p3 === 1'b0)) begin
          watch_due = 1;
          watch_due_cycle = run_cycles;
        end
      end
    end
  end

  // Knobs of each test, before plusargs
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    test_name = name;
    active = 1;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 20;
    commit_latency = 6;
    apb_permille = 0;
    safe_pin_permille = 0;
    if (name inside {"ecc_degraded", "ecc_healthy"}) begin
      l1i_max_latency = 2;
      l1i_ready_percent = 100;
      itlb_max_latency = 1;
      itlb_ready_percent = 100;
    end
    return 1;
  endfunction

  // Registry look-ups
  function automatic kh_ram_registry_pkg::ram_handle find_ram(string path, int unsigned depth,
                                                              int unsigned width);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    ram = kh_ram_registry_pkg::lookup(path);
    if (ram == null || ram.depth != depth || ram.width != width) begin
      fail($sformatf("no RAM wrapper of %0d x %0d at %s", depth, width, path));
      return null;
    end
    return ram;
  endfunction

  function automatic void find_arrays();
    /*verilator no_inline_task*/
    for (int bank = 0; bank < BTB_BANKS; bank++)
      btb_bank[bank] = find_ram($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", bank), BTB_BANK_ROWS,
                                BTB_ROW_WIDTH);
    for (int bank = 0; bank < 2; bank++) begin
      bimodal_bank[bank] = find_ram($sformatf("tb.dut.u_bpu.u_tage.g_bimodal_bank[%0d].u_ram", bank),
                                    BIMODAL_BANK_ROWS, BRANCH_SLOTS * 3);
      for (int table_index = 0; table_index < TAGE_TABLES; table_index++)
        tagged_bank[table_index][bank] = find_ram(
            $sformatf("tb.dut.u_bpu.u_tage.g_table[%0d].g_bank[%0d].u_ram", table_index, bank), TAGE_BANK_ROWS,
            BRANCH_SLOTS * 16);
      itc_bank[bank] = find_ram($sformatf("tb.dut.u_bpu.u_itc.g_bank[%0d].u_ram", bank), ITC_BANK_ROWS,
                                $bits(itc_entry_t));
      for (int way = 0; way < UOP_CACHE_WAYS; way++)
        uop_tag_ram[bank][way] = find_ram(
            $sformatf("tb.dut.u_uop_cache.g_tag_bank[%0d].g_tag_way[%0d].u_tag_ram", bank, way),
            UOP_CACHE_SETS / 2, UOP_TAG_BITS);
      uop_line_ram[bank] = find_ram($sformatf("tb.dut.u_uop_cache.g_data_bank[%0d].u_data_ram", bank),
                                    UOP_CACHE_SETS * UOP_CACHE_WAYS / 2, UOP_LINE_BITS);
    end
  endfunction

  // Register access
  task automatic read_reg(input logic [APB_ADDR_WIDTH-1:0] address, output logic [31:0] data);
    /*verilator no_inline_task*/
    logic error;
    tb.apb.read_register(address, data, error);
    if (error !== 1'b0) fail($sformatf("APB read of %h answered with PSLVERR %b", address, error));
  endtask

  task automatic write_reg(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data);
    /*verilator no_inline_task*/
    logic error;
    tb.apb.write_register(address, data, error);
    if (error !== 1'b0) fail($sformatf("APB write of %h to %h answered with PSLVERR %b", data, address, error));
  endtask

  task automatic read_counts(output counts_t counts);
    /*verilator no_inline_task*/
    logic [31:0] value;
    read_reg(REG_ERROR_COUNT, value);
    counts.corrected = value[15:0];
    counts.detected = value[31:16];
    read_reg(REG_WAY_COUNT, counts.way_count);
    read_reg(REG_ERROR_STATUS_0, counts.status_0);
    read_reg(REG_ERROR_STATUS_1, counts.status_1);
    read_reg(REG_RETIRE, value);
    counts.retired = value[3:0];
    counts.cycle = run_cycles;
  endtask

  // WAY_COUNT decays every 32,768 cycles after reset, so exact counts are compared only within one
  // period, with two cycles of margin for the register read
  function automatic bit same_decay_period(counts_t first, counts_t last);
    /*verilator no_inline_task*/
    return (first.cycle + WAY_DECAY_PERIOD - 2) / WAY_DECAY_PERIOD == (last.cycle + WAY_DECAY_PERIOD + 2) / WAY_DECAY_PERIOD;
  endfunction

  function automatic int unsigned way_field(logic [31:0] way_count, int way);
    /*verilator no_inline_task*/
    return way_count[8*way+:8];
  endfunction

  // Sticky bit 4 s + v of the 64 status bits
  function automatic int unsigned fault_bit(fault_source_e source, fault_severity_e severity);
    /*verilator no_inline_task*/
    return SEVERITIES * int'(source) + int'(severity);
  endfunction

  function automatic bit status_bit(counts_t counts, fault_source_e source, fault_severity_e severity);
    /*verilator no_inline_task*/
    int unsigned index;
    index = fault_bit(source, severity);
    return index < 32 ? counts.status_0[index] : counts.status_1[index-32];
  endfunction

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_init_done();
    /*verilator no_inline_task*/
    logic [31:0] status;
    read_reg(REG_ID, status);
    require(status == 32'h4B48_0100, $sformatf("ID reads %h, expected 4b480100", status));
    for (int tries = 0; tries < 200 && running(); tries++) begin
      read_reg(REG_STATUS, status);
      if (status[0] === 1'b1) return;
      wait_cycles(64);
    end
    fail($sformatf("STATUS.INIT_DONE did not rise within %0d cycles of reset (STATUS reads %h)", run_cycles, status));
  endtask

  // BTB rows
  function automatic logic [BTB_CODE_WIDTH-1:0] way_code(int set, int way);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::word_t row_bits;
    row_bits = btb_bank[set % BTB_BANKS].peek(set / BTB_BANKS);
    return row_bits[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH];
  endfunction

  function automatic void flip_way_bits(int set, int way, int first, int second = -1);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::word_t row_bits;
    row_bits = btb_bank[set % BTB_BANKS].peek(set / BTB_BANKS);
    row_bits[BTB_CODE_WIDTH*way+first] = ~row_bits[BTB_CODE_WIDTH*way+first];
    if (second >= 0) row_bits[BTB_CODE_WIDTH*way+second] = ~row_bits[BTB_CODE_WIDTH*way+second];
    btb_bank[set % BTB_BANKS].poke(set / BTB_BANKS, row_bits);
    $display("progress: cycle %0d flipped bit %0d%s of BTB set %0d way %0d", run_cycles, first,
             second >= 0 ? $sformatf(" and %0d", second) : "", set, way);
  endfunction

  // BTB set of a loop transfer. The loop starts at a window base and runs straight to its branch,
  // so every block that reads the transfer starts at a window base.
  function automatic int loop_set(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    return int'(kh_ref_pkg::reference_btb_set(window_base(pc), pc));
  endfunction

  // Way holding a clean entry for the branch at pc, skipping the ways in the mask, or -1
  function automatic int branch_way(logic [PC_WIDTH-1:0] pc, logic [3:0] skip = '0);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window;
    window = window_base(pc);
    for (int way = 0; way < BTB_WAYS; way++) begin
      logic [BTB_CODE_WIDTH-1:0] code;
      btb_entry_t entry;
      if (skip[way]) continue;
      code = way_code(loop_set(pc), way);
      entry = btb_entry_t'(code[SECDED_DATA-1:0]);
      if (kh_ecc_pkg::secded_encode(entry) == code && entry.valid
          && entry.tag == kh_ref_pkg::reference_btb_tag(window)
          && entry.offset == HALFWORD_INDEX_WIDTH'((pc - window) / 2) && entry.cfi == CFI_BRANCH)
        return way;
    end
    return -1;
  endfunction

  task automatic wait_branch_way(input logic [3:0] skip, output int way);
    /*verilator no_inline_task*/
    way = -1;
    for (int cycles = 0; cycles < 20000 && running(); cycles += 16) begin
      way = branch_way(branch_pc, skip);
      if (way >= 0) return;
      wait_cycles(16);
    end
    if (running()) fail($sformatf("the loop branch at %h was not found in an allowed BTB way (skipping %b)",
                                  branch_pc, skip));
  endtask

  // First new value of a way after an upset, sampled every cycle
  task automatic wait_way_change(input int set, input int way, input logic [BTB_CODE_WIDTH-1:0] corrupted,
                                 output bit changed, output logic [BTB_CODE_WIDTH-1:0] value);
    /*verilator no_inline_task*/
    changed = 0;
    value = corrupted;
    for (int cycles = 0; cycles < SCRUB_TIMEOUT && running(); cycles++) begin
      @(negedge clk);
      value = way_code(set, way);
      if (value != corrupted) begin
        changed = 1;
        $display("progress: cycle %0d BTB set %0d way %0d rewritten %0d cycles after the upset: %h", run_cycles,
                 set, way, cycles, value);
        return;
      end
    end
  endtask

  // Loop of five windows closed by a backward branch, for the BTB tests
  function automatic void loop_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    region_low = LOOP_START;
    pc = LOOP_START;
    while (pc < LOOP_START + 32 * LOOP_WINDOWS - 10) pc = emit_mutable(pc, chance(50));
    branch_pc = pc;
    add_slot(pc, enc_b(int'(LOOP_START - pc), 0, 1, 1), SLOT_PLAIN);
    add_slot(pc + 4, enc_j(int'(LOOP_START - (pc + 4)), 0), SLOT_PLAIN);
    region_high = pc + 8;
    trace.delete();
    for (int round = 0; round < 4; round++) void'(append_loop(LOOP_START, LOOP_ROUND, '0));
    extend_loop = 1;
    $display("program: loop of %0d bytes at %h, branch at %h in BTB set %0d", pc + 8 - LOOP_START, LOOP_START,
             branch_pc, loop_set(branch_pc));
  endfunction

  // Kernel passes, each entered by a flush after the last instruction of the one before
  function automatic void add_pass();
    /*verilator no_inline_task*/
    flush_after[trace.size() - 1] = 1;
    foreach (pass_trace[i]) trace.push_back(pass_trace[i]);
    passes++;
    if (target_passes > 0 && passes >= target_passes) extend_passes = 0;
    $display("progress: pass %0d of the kernel appended, trace of %0d", passes, trace.size());
  endfunction

  function automatic void kernel_passes();
    /*verilator no_inline_task*/
    tb.kernel_program();
    void'($value$plusargs("kernel=%s", kernel_name));
    pass_trace = trace;
    passes = 1;
  endfunction

  // Program of each test
  function automatic void build(string name);
    /*verilator no_inline_task*/
    case (name)
      "ecc_btb_double", "ecc_btb_single", "ecc_retire_count", "ecc_retire_repeat": loop_program();
      "ecc_upsets": begin
        kernel_passes();
        extend_passes = 1;
      end
      "ecc_degraded", "ecc_healthy": begin
        kernel_passes();
        target_passes = (DEGRADED_INSTRUCTIONS + pass_trace.size() - 1) / pass_trace.size();
        while (passes < target_passes) add_pass();
        measure_first = pass_trace.size();
        $display("program: %0d passes of %s, measured from trace position %0d", passes, kernel_name,
                 measure_first);
      end
      default: ;
    endcase
  endfunction

  // Double-bit error in the hit way of the loop branch
  task automatic btb_double();
    /*verilator no_inline_task*/
    counts_t prior, later;
    logic [31:0] record;
    int way, set;
    logic [BTB_CODE_WIDTH-1:0] code, value;
    bit changed;

    read_counts(prior);
    require(prior.corrected == 0 && prior.detected == 0, "ERROR_COUNT is zero before the upset");
    wait_branch_way('0, way);
    if (way < 0) return;
    set = loop_set(branch_pc);
    @(negedge clk);
    code = way_code(set, way);
    flip_way_bits(set, way, TARGET_BIT_LOW, TARGET_BIT_HIGH);
    wait_way_change(set, way, way_code(set, way), changed, value);
    require(changed, $sformatf("BTB set %0d way %0d was scrubbed within %0d cycles of the double-bit error", set,
                               way, SCRUB_TIMEOUT));
    if (changed) require(value == '0, $sformatf("the scrub wrote way %0d of set %0d as zero (read %h, was %h)",
                                                 way, set, value, code));
    wait_cycles(SETTLE_CYCLES);
    read_counts(later);
    require(later.detected == 1 && later.corrected == 0,
            $sformatf("ERROR_COUNT counts the double-bit error once as detected (corrected %0d, detected %0d)",
                      later.corrected, later.detected));
    require(status_bit(later, FAULT_SOURCE_BTB, SEVERITY_DETECTED), "ERROR_STATUS_0.BTB has its detected bit set");
    require(later.status_0 == 32'h0000_0020 && later.status_1 == '0,
            $sformatf("no other sticky status bit is set (ERROR_STATUS_0 %h, ERROR_STATUS_1 %h)", later.status_0,
                      later.status_1));
    require(later.way_count == '0, $sformatf("WAY_COUNT holds for an uncorrectable error (%h)", later.way_count));
    read_reg(way < 2 ? REG_UNCORRECTABLE_0 : REG_UNCORRECTABLE_1, record);
    record = record >> (16 * (way % 2));
    require(record[15] && record[9:0] == 10'(set),
            $sformatf("UNCORRECTABLE records set %0d for way %0d (valid %b, set %0d)", set, way, record[15],
                      record[9:0]));
    require(later.retired == '0, "no way retired after one uncorrectable error");
    require(events[FAULT_SOURCE_BTB][SEVERITY_DETECTED] == 1 && events_total == 1,
            $sformatf("one fault event (BTB, detected) reached the safety manager (%0d of that pair, %0d in all)",
                      events[FAULT_SOURCE_BTB][SEVERITY_DETECTED], events_total));
    require(sm_fault_pending === 1'b1, "ifu_sm_fault_pending is high for a detected error");
    steps_done++;
  endtask

  // Single-bit errors in the hit way: a target bit, a Hamming check bit and the overall parity bit
  task automatic btb_single();
    /*verilator no_inline_task*/
    int bits[3] = '{TARGET_BIT_LOW, HAMMING_BIT, PARITY_BIT};
    counts_t prior, later;
    int way, set;
    logic [BTB_CODE_WIDTH-1:0] code, value;
    bit changed;

    set = loop_set(branch_pc);
    foreach (bits[round]) begin
      wait_branch_way('0, way);
      if (way < 0) return;
      read_counts(prior);
      @(negedge clk);
      code = way_code(set, way);
      flip_way_bits(set, way, bits[round]);
      wait_way_change(set, way, way_code(set, way), changed, value);
      require(changed, $sformatf("BTB set %0d way %0d was scrubbed within %0d cycles of the single-bit error",
                                 set, way, SCRUB_TIMEOUT));
      if (changed) require(value == code, $sformatf("the scrub corrected way %0d of set %0d (read %h, expected %h)",
                                                     way, set, value, code));
      wait_cycles(SETTLE_CYCLES);
      read_counts(later);
      require(later.corrected == prior.corrected + 1 && later.detected == prior.detected,
              $sformatf("ERROR_COUNT.CORRECTED grew by one (corrected %0d to %0d, detected %0d to %0d)",
                        prior.corrected, later.corrected, prior.detected, later.detected));
      if (same_decay_period(prior, later)) begin
        for (int other = 0; other < BTB_WAYS; other++) begin
          int unsigned expected;
          expected = way_field(prior.way_count, other) + (other == way ? 1 : 0);
          require(way_field(later.way_count, other) == expected,
                  $sformatf("WAY_COUNT.WAY%0d is %0d after an error in way %0d (expected %0d)", other,
                            way_field(later.way_count, other), way, expected));
        end
      end else begin
        $display("progress: cycle %0d WAY_COUNT not compared, because a decay fell between its readings", run_cycles);
      end
      steps_done++;
    end
    require(later.status_0 == 32'h0000_0010 && later.status_1 == '0,
            $sformatf("only ERROR_STATUS_0.BTB's corrected bit is set (ERROR_STATUS_0 %h, ERROR_STATUS_1 %h)",
                      later.status_0, later.status_1));
    require(later.retired == '0, "no way retired at the reset WAY_LIMIT");
    require(events[FAULT_SOURCE_BTB][SEVERITY_CORRECTED] == 1 && events_total == 1,
            $sformatf("one fault event (BTB, corrected) reached the safety manager (%0d of that pair, %0d in all)",
                      events[FAULT_SOURCE_BTB][SEVERITY_CORRECTED], events_total));
    require(sm_fault_pending === 1'b0, "ifu_sm_fault_pending stays low, because PENDING_ENABLE leaves out corrected errors");
  endtask

  // Corrected errors in one way until WAY_LIMIT retires it
  task automatic retire_count();
    /*verilator no_inline_task*/
    localparam int unsigned LIMIT = 3;
    counts_t prior, later;
    logic [31:0] value32;
    int first_way, set, new_way;
    logic [BTB_CODE_WIDTH-1:0] code, value;
    bit changed;

    set = loop_set(branch_pc);
    write_reg(REG_WAY_LIMIT, LIMIT);
    read_reg(REG_WAY_LIMIT, value32);
    require(value32[7:0] == LIMIT, $sformatf("WAY_LIMIT reads back %0d", value32[7:0]));
    wait_branch_way('0, first_way);
    if (first_way < 0) return;
    for (int round = 1; round <= LIMIT; round++) begin
      read_counts(prior);
      @(negedge clk);
      code = way_code(set, first_way);
      flip_way_bits(set, first_way, TARGET_BIT_LOW + round);
      // The error that retires the way may find it retired at its scrub, which then writes it back as
      // read, and a retired way's contents are free, so only the earlier rounds check the scrub
      if (round < LIMIT) begin
        wait_way_change(set, first_way, way_code(set, first_way), changed, value);
        require(changed && value == code, $sformatf("round %0d: the scrub corrected way %0d of set %0d", round,
                                                    first_way, set));
      end
      wait_cycles(SETTLE_CYCLES);
      read_counts(later);
      require(later.cycle < WAY_DECAY_PERIOD - 2,
              $sformatf("round %0d ended at cycle %0d, before the first WAY_COUNT decay", round, later.cycle));
      require(way_field(later.way_count, first_way) == round,
              $sformatf("round %0d: WAY_COUNT.WAY%0d is %0d", round, first_way, way_field(later.way_count, first_way)));
      require(later.corrected == round && later.detected == 0,
              $sformatf("round %0d: ERROR_COUNT is corrected %0d, detected %0d", round, later.corrected, later.detected));
      if (round < LIMIT) require(later.retired == '0, $sformatf("round %0d: no way retired below the limit", round));
      else require(later.retired == 4'(1 << first_way),
                   $sformatf("RETIRE.MASK is %b after WAY_COUNT.WAY%0d reached WAY_LIMIT", later.retired, first_way));
      steps_done++;
    end
    require(status_bit(later, FAULT_SOURCE_BTB, SEVERITY_RETIRED), "ERROR_STATUS_0.BTB has its retired bit set");
    require(events[FAULT_SOURCE_BTB][SEVERITY_RETIRED] == 1,
            $sformatf("one fault event (BTB, retired) reached the safety manager (%0d)",
                      events[FAULT_SOURCE_BTB][SEVERITY_RETIRED]));
    require(events[FAULT_SOURCE_BTB][SEVERITY_CORRECTED] == 1,
            $sformatf("one fault event (BTB, corrected) for the sticky bit (%0d)",
                      events[FAULT_SOURCE_BTB][SEVERITY_CORRECTED]));

    // The branch is trained again into an active way
    wait_branch_way(4'(1 << first_way), new_way);
    if (new_way >= 0) $display("progress: cycle %0d loop branch trained again into way %0d", run_cycles, new_way);

    // A retired way reports nothing
    read_counts(prior);
    @(negedge clk);
    flip_way_bits(set, first_way, TARGET_BIT_LOW);
    wait_cycles(3 * SETTLE_CYCLES);
    read_counts(later);
    // WAY_COUNT may decay in the meantime, but it must not grow
    for (int way = 0; way < BTB_WAYS; way++)
      require(way_field(later.way_count, way) <= way_field(prior.way_count, way),
              $sformatf("WAY_COUNT.WAY%0d did not grow after an upset in retired way %0d (%0d to %0d)", way,
                        first_way, way_field(prior.way_count, way), way_field(later.way_count, way)));
    require(later.corrected == prior.corrected && later.detected == prior.detected,
            $sformatf("an upset in retired way %0d is not counted (ERROR_COUNT %0d/%0d to %0d/%0d)",
                      first_way, prior.corrected, prior.detected, later.corrected, later.detected));
    require(!safe_seen, "the unit stayed out of safe state");
    steps_done++;
  endtask

  // Double-bit error in one way; waits for its scrub when asked
  task automatic double_error(input int set, input int way, input bit wait_scrub, input string label);
    /*verilator no_inline_task*/
    logic [BTB_CODE_WIDTH-1:0] value;
    bit changed;
    @(negedge clk);
    flip_way_bits(set, way, TARGET_BIT_LOW, TARGET_BIT_HIGH);
    if (!wait_scrub) return;
    wait_way_change(set, way, way_code(set, way), changed, value);
    require(changed && value == '0, $sformatf("%s: the scrub wrote way %0d of set %0d as zero", label, way, set));
  endtask

  task automatic check_record(int way, int set, string label);
    /*verilator no_inline_task*/
    logic [31:0] record;
    read_reg(way < 2 ? REG_UNCORRECTABLE_0 : REG_UNCORRECTABLE_1, record);
    record = record >> (16 * (way % 2));
    require(record[15] && record[9:0] == 10'(set),
            $sformatf("%s: UNCORRECTABLE records set %0d for way %0d (valid %b, set %0d)", label, set, way,
                      record[15], record[9:0]));
  endtask

  task automatic wait_retired(input logic [3:0] expected, input string label);
    /*verilator no_inline_task*/
    logic [31:0] value;
    for (int tries = 0; tries < 60 && running(); tries++) begin
      read_reg(REG_RETIRE, value);
      if (value[3:0] == expected) return;
      wait_cycles(32);
    end
    fail($sformatf("%s: RETIRE.MASK is %b, expected %b", label, value[3:0], expected));
  endtask

  // Repeated uncorrectable errors at one set, then a retirement beyond RETIRE_LIMIT
  task automatic retire_repeat();
    /*verilator no_inline_task*/
    counts_t later;
    logic [31:0] value;
    int way, second_way, set;

    set = loop_set(branch_pc);
    write_reg(REG_RETIRE_LIMIT, 1);
    read_reg(REG_RETIRE_LIMIT, value);
    require(value[2:0] == 1, $sformatf("RETIRE_LIMIT reads back %0d", value[2:0]));
    wait_branch_way('0, way);
    if (way < 0) return;

    // First uncorrectable error in the way records its set
    double_error(set, way, 1, "first error");
    wait_cycles(SETTLE_CYCLES);
    check_record(way, set, "first error");
    read_counts(later);
    require(later.retired == '0 && later.detected == 1, $sformatf(
            "first error: detected once, nothing retired (detected %0d, RETIRE %b)", later.detected, later.retired));
    steps_done++;

    // The second at the same set retires the way
    wait_branch_way('0, second_way);
    double_error(set, way, 0, "second error");
    wait_retired(4'(1 << way), "second error at the recorded set");
    wait_cycles(SETTLE_CYCLES);
    read_counts(later);
    require(later.detected == 2, $sformatf("second error: DETECTED is %0d", later.detected));
    require(status_bit(later, FAULT_SOURCE_BTB, SEVERITY_RETIRED), "ERROR_STATUS_0.BTB has its retired bit set");
    require(events[FAULT_SOURCE_BTB][SEVERITY_RETIRED] == 1,
            $sformatf("one fault event (BTB, retired) (%0d)", events[FAULT_SOURCE_BTB][SEVERITY_RETIRED]));
    require(!safe_seen, "the retirement within RETIRE_LIMIT leaves the unit out of safe state");
    steps_done++;

    // Another way at the same set: its record, then a retirement that the limit refuses
    second_way = (way + 1) % BTB_WAYS;
    double_error(set, second_way, 1, "third error");
    wait_cycles(SETTLE_CYCLES);
    check_record(second_way, set, "third error");
    read_counts(later);
    require(later.detected == 3 && later.retired == 4'(1 << way) && !safe_seen,
            $sformatf("third error: detected %0d, RETIRE %b, safe state %0d", later.detected, later.retired, safe_seen));
    steps_done++;
    double_error(set, second_way, 0, "fourth error");
    for (int cycles = 0; cycles < SCRUB_TIMEOUT && running() && !safe_seen; cycles++) @(posedge clk);
    require(safe_seen, "a retirement beyond RETIRE_LIMIT entered safe state");
    wait_cycles(SETTLE_CYCLES);
    read_counts(later);
    read_reg(REG_SAFE_STATUS, value);
    require(value[0] == 1'b1 && value[7:4] == FAULT_SOURCE_RETIRE_LIMIT && value[31:16] == 1,
            $sformatf("SAFE_STATUS shows safe state %0d, source %0d, entries %0d (expected 1, %0d, 1)", value[0],
                      value[7:4], value[31:16], FAULT_SOURCE_RETIRE_LIMIT));
    read_reg(REG_STATUS, value);
    require(value[1] == 1'b1, "STATUS.SAFE_STATE is set");
    require(later.retired == 4'(1 << way), $sformatf("the refused retirement left RETIRE.MASK at %b", later.retired));
    require(later.detected == 4, $sformatf("fourth error: DETECTED is %0d", later.detected));
    require(status_bit(later, FAULT_SOURCE_RETIRE_LIMIT, SEVERITY_FATAL),
            "ERROR_STATUS_1.RETIRE_LIMIT has its fatal bit set");
    require(events[FAULT_SOURCE_RETIRE_LIMIT][SEVERITY_FATAL] == 1,
            $sformatf("one fault event (RETIRE_LIMIT, fatal) (%0d)", events[FAULT_SOURCE_RETIRE_LIMIT][SEVERITY_FATAL]));
    require(sm_safe_state === 1'b1, "ifu_sm_safe_state is high");
    steps_done++;

    // Safe-state fetch runs on
    while (running() && committed_uops < uops_at_safe + 3000) @(posedge clk);
  endtask

  // Upsets

  function automatic kh_ram_registry_pkg::ram_handle ram_of(int array, int bank);
    /*verilator no_inline_task*/
    case (array)
      ARRAY_BTB: return btb_bank[bank];
      ARRAY_BIMODAL: return bimodal_bank[bank];
      ARRAY_TAGGED_1, ARRAY_TAGGED_2, ARRAY_TAGGED_3, ARRAY_TAGGED_4: return tagged_bank[array-ARRAY_TAGGED_1][bank];
      ARRAY_ITC: return itc_bank[bank];
      ARRAY_UOP_TAG: return uop_tag_ram[bank % 2][bank / 2];
      ARRAY_UOP_LINE: return uop_line_ram[bank];
      default: return null;
    endcase
  endfunction

  function automatic bit is_flop_array(int array);
    /*verilator no_inline_task*/
    return array == ARRAY_UBTB || array == ARRAY_RAS;
  endfunction

  function automatic logic [127:0] flop_entry(int array, int index);
    /*verilator no_inline_task*/
    if (array == ARRAY_UBTB) return 128'(tb.dut.u_bpu.u_ubtb.entry_q[index]);
    return 128'(tb.dut.u_bpu.u_ras.entry_q[index]);
  endfunction

  function automatic void set_flop_entry(int array, int index, logic [127:0] value);
    /*verilator no_inline_task*/
    if (array == ARRAY_UBTB) tb.dut.u_bpu.u_ubtb.entry_q[index] = ubtb_entry_t'(value);
    else tb.dut.u_bpu.u_ras.entry_q[index] = ras_entry_t'(value);
  endfunction

  function automatic sample_t recent_sample();
    /*verilator no_inline_task*/
    sample_t sample;
    sample.start_pc = trace.size() > 0 ? trace[tb.backend.position < trace.size() ? tb.backend.position : 0] : '0;
    sample.ghist = '0;
    if (samples.size() == 0) return sample;
    return samples[$urandom_range(samples.size() - 1, samples.size() > 64 ? samples.size() - 64 : 0)];
  endfunction

  // Row, bank and bit of an upset; targeted places the upset where a recent block looked
  function automatic upset_t place_upset(int array, bit targeted);
    /*verilator no_inline_task*/
    upset_t upset;
    sample_t sample;
    upset.array = array;
    upset.bank = 0;
    upset.row = 0;
    sample = recent_sample();
    case (array)
      ARRAY_UBTB: begin
        int candidates[$];
        upset.row = $urandom_range(UBTB_ENTRIES - 1, 0);
        if (targeted) begin
          for (int index = 0; index < UBTB_ENTRIES; index++) begin
            ubtb_entry_t entry;
            entry = tb.dut.u_bpu.u_ubtb.entry_q[index];
            if (!entry.data.valid || entry.parity != kh_ref_pkg::even_parity(entry.data)) continue;
            foreach (samples[i]) begin
              if (samples[i].start_pc[UBTB_TAG_WIDTH:1] == entry.data.tag) begin
                candidates.push_back(index);
                break;
              end
            end
          end
          if (candidates.size() > 0) upset.row = candidates[$urandom_range(candidates.size() - 1, 0)];
        end
        // Bits below the tag, so that the entry's own lookups still match it
        upset.bit_index = targeted ? $urandom_range(46, 0) : $urandom_range($bits(ubtb_entry_t) - 1, 0);
      end
      ARRAY_RAS: begin
        upset.row = targeted ? int'(tb.dut.u_bpu.u_ras.pointer_q) : $urandom_range(RAS_ENTRIES - 1, 0);
        upset.bit_index = $urandom_range($bits(ras_entry_t) - 1, 0);
      end
      ARRAY_BTB: begin
        int set;
        set = targeted ? int'(kh_ref_pkg::reference_btb_set(sample.start_pc, sample.start_pc))
                       : $urandom_range(BTB_SETS - 1, 0);
        upset.bank = set % BTB_BANKS;
        upset.row = set / BTB_BANKS;
        upset.bit_index = BTB_CODE_WIDTH * $urandom_range(BTB_WAYS - 1, 0) + $urandom_range(BTB_CODE_WIDTH - 1, 0);
      end
      ARRAY_BIMODAL: begin
        logic [BIMODAL_ROW_WIDTH-1:0] row;
        row = targeted ? bimodal_row(sample.start_pc) : BIMODAL_ROW_WIDTH'($urandom);
        upset.bank = row[0];
        upset.row = row[BIMODAL_ROW_WIDTH-1:1];
        upset.bit_index = $urandom_range(BRANCH_SLOTS * 3 - 1, 0);
      end
      ARRAY_TAGGED_1, ARRAY_TAGGED_2, ARRAY_TAGGED_3, ARRAY_TAGGED_4: begin
        logic [TAGE_INDEX_WIDTH-1:0] index;
        index = targeted ? tage_index(sample.start_pc, sample.ghist, array - ARRAY_TAGGED_1)
                         : TAGE_INDEX_WIDTH'($urandom);
        upset.bank = index[0];
        upset.row = index[TAGE_INDEX_WIDTH-1:1];
        upset.bit_index = $urandom_range(BRANCH_SLOTS * 16 - 1, 0);
      end
      ARRAY_ITC: begin
        logic [ITC_INDEX_WIDTH-1:0] index;
        index = targeted ? itc_index(sample.start_pc, sample.ghist) : ITC_INDEX_WIDTH'($urandom);
        upset.bank = index[0];
        upset.row = index[ITC_INDEX_WIDTH-1:1];
        upset.bit_index = $urandom_range($bits(itc_entry_t) - 1, 0);
      end
      ARRAY_UOP_TAG, ARRAY_UOP_LINE: begin
        int set, way;
        set = $urandom_range(UOP_CACHE_SETS - 1, 0);
        way = $urandom_range(UOP_CACHE_WAYS - 1, 0);
        if (targeted) begin
          for (int tries = 0; tries < 64 && samples.size() > 0; tries++) begin
            int found_set, found_way;
            if (tb.probe.find_line(samples[$urandom_range(samples.size() - 1, 0)].start_pc, found_set, found_way)) begin
              set = found_set;
              way = found_way;
              break;
            end
          end
        end
        if (array == ARRAY_UOP_TAG) begin
          upset.bank = (set % 2) + 2 * way;
          upset.row = set / 2;
          upset.bit_index = $urandom_range(UOP_TAG_BITS - 1, 0);
        end else begin
          upset.bank = way % 2;
          upset.row = 4 * set + way / 2;
          upset.bit_index = $urandom_range(UOP_LINE_BITS - 1, 0);
        end
      end
      default: ;
    endcase
    upset.place = $sformatf("%s bank %0d row %0d bit %0d", array_name(array), upset.bank, upset.row,
                            upset.bit_index);
    return upset;
  endfunction

  // Flip the bit now, at a falling edge
  function automatic void apply_upset(ref upset_t upset);
    /*verilator no_inline_task*/
    if (is_flop_array(upset.array)) begin
      logic [127:0] value;
      value = flop_entry(upset.array, upset.row);
      value[upset.bit_index] = ~value[upset.bit_index];
      set_flop_entry(upset.array, upset.row, value);
      upset.flop_corrupted = value;
    end else begin
      kh_ram_registry_pkg::ram_handle ram;
      kh_ram_registry_pkg::word_t value;
      ram = ram_of(upset.array, upset.bank);
      value = ram.peek(upset.row);
      value[upset.bit_index] = ~value[upset.bit_index];
      ram.poke(upset.row, value);
      upset.corrupted = value;
    end
    injected[upset.array]++;
  endfunction

  // Take an upset back if its unit still holds it
  function automatic bit undo_upset(upset_t upset);
    /*verilator no_inline_task*/
    if (is_flop_array(upset.array)) begin
      logic [127:0] value;
      value = flop_entry(upset.array, upset.row);
      if (value != upset.flop_corrupted) return 0;
      value[upset.bit_index] = ~value[upset.bit_index];

      // Leave a uBTB entry empty and clean, because a valid clean entry that changes without a
      // write fails the uBTB checker
      if (upset.array == ARRAY_UBTB) begin
        ubtb_entry_t entry;
        entry = ubtb_entry_t'(value);
        entry.data.valid = 1'b0;
        entry.parity = ^entry.data;
        value = 128'(entry);
      end
      set_flop_entry(upset.array, upset.row, value);
    end else begin
      kh_ram_registry_pkg::ram_handle ram;
      kh_ram_registry_pkg::word_t value;
      ram = ram_of(upset.array, upset.bank);
      value = ram.peek(upset.row);
      if (value != upset.corrupted) return 0;
      value[upset.bit_index] = ~value[upset.bit_index];
      ram.poke(upset.row, value);
    end
    return 1;
  endfunction

  // One upset: counted once when a lookup finds it, and taken back when none does
  task automatic upset_episode(int array);
    /*verilator no_inline_task*/
    upset_t upset;
    counts_t prior, later;
    bit seen;
    bit predicted;
    longint unsigned start_cycle;
    int unsigned delta, expected_corrected;
    fault_severity_e severity;

    read_counts(prior);
    @(negedge clk);
    upset = place_upset(array, 1'b1);
    apply_upset(upset);
    watch = upset;
    watch_due = 0;
    watch_active = is_flop_array(array);
    severity = array == ARRAY_BTB ? SEVERITY_CORRECTED : SEVERITY_DETECTED;
    seen = 0;
    start_cycle = run_cycles;
    while (run_cycles < start_cycle + FIND_TIMEOUT && running()) begin
      wait_cycles(32);
      read_counts(later);
      if (later.corrected + later.detected != prior.corrected + prior.detected) begin
        seen = 1;
        break;
      end
    end
    if (!seen) begin
      @(negedge clk);
      void'(undo_upset(upset));
    end
    watch_active = 0;
    predicted = watch_due;
    wait_cycles(SETTLE_CYCLES);
    read_counts(later);
    delta = (later.corrected + later.detected) - (prior.corrected + prior.detected);
    if (delta > 0) seen = 1;
    $display("progress: cycle %0d upset %0d in %s %s, counted %0d%s", run_cycles, episodes_done, upset.place,
             seen ? "found" : "not found", delta,
             predicted ? $sformatf(", report due at cycle %0d", watch_due_cycle) : "");
    if (predicted) due_count++;
    if (!running()) return;
    if (delta > 1) begin
      counted_twice++;
      fail($sformatf("upset in %s counted %0d times (ERROR_COUNT %0d/%0d to %0d/%0d)", upset.place, delta,
                     prior.corrected, prior.detected, later.corrected, later.detected));
    end else if (seen) begin
      found[array]++;
      found_total++;
      expected_corrected = severity == SEVERITY_CORRECTED ? 1 : 0;
      require(later.corrected - prior.corrected == expected_corrected,
              $sformatf("upset in %s counted as %s", upset.place, severity.name()));
      require(status_bit(later, fault_source_e'(array), severity),
              $sformatf("the sticky bit of %s with %s is set", array_name(array), severity.name()));
    end else if (predicted) begin
      fail($sformatf("upset in %s was not counted, although its report was due at cycle %0d", upset.place,
                     watch_due_cycle));
    end
    episodes_done++;
  endtask

  task automatic upsets();
    /*verilator no_inline_task*/
    counts_t last;
    wait_cycles(2000);
    for (int round = 0; round < UPSET_ROUNDS && running(); round++)
      for (int array = 0; array < ARRAYS && running(); array++) upset_episode(array);
    if (!running()) return;
    wait_cycles(2 * SETTLE_CYCLES);
    read_counts(last);
    require(last.corrected + last.detected == found_total,
            $sformatf("ERROR_COUNT totals %0d, the number of upsets found (%0d)", last.corrected + last.detected,
                      found_total));

    // One event for each sticky bit, and none without one
    for (int source = 0; source < FAULT_SOURCES; source++) begin
      for (int severity = 0; severity < SEVERITIES; severity++) begin
        bit sticky;
        sticky = status_bit(last, fault_source_e'(source), fault_severity_e'(severity));
        require(events[source][severity] == (sticky ? 1 : 0),
                $sformatf("%0d events of source %0d and severity %0d for a sticky bit that reads %0d",
                          events[source][severity], source, severity, sticky));
      end
    end
    require(!safe_seen, "the unit stayed out of safe state");
    steps_done++;
    extend_passes = 0;
  endtask

  // Two ways retired through RETIRE and one random upset every 10,000 cycles. +degraded_no_retire
  // and +degraded_no_upsets leave out one of the two, to split the loss between them.
  task automatic degraded();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic write_error, read_error;
    int start;
    void'($value$plusargs("kernel=%s", kernel_name));
    degraded_no_retire = $test$plusargs("degraded_no_retire");
    degraded_no_upsets = $test$plusargs("degraded_no_upsets");
    case (kernel_name)
      "conv_int8": start = 0;
      "fir": start = 3;
      "quicksort": start = 6;
      default: start = 9;
    endcase

    // Retire the ways unless left out
    write_error = 1'b0;
    if (!degraded_no_retire) tb.apb.write_register(REG_RETIRE, 32'(DEGRADED_RETIRED), write_error);
    tb.apb.read_register(REG_RETIRE, value, read_error);
    degraded_mask_read = value[3:0];
    degraded_mask_valid = write_error === 1'b0 && read_error === 1'b0;
    $display("degraded: RETIRE %s, reads back %b%s", degraded_no_retire ? "not written" : $sformatf("written %b", DEGRADED_RETIRED),
             degraded_mask_read, degraded_mask_valid ? "" : " with PSLVERR");
    if (degraded_no_upsets) begin
      $display("degraded: no upsets injected");
      return;
    end
    while (running()) begin
      upset_t upset;
      repeat (DEGRADED_SPACING) begin
        @(posedge clk);
        if (!running()) return;
      end
      @(negedge clk);
      upset = place_upset((start + degraded_upsets) % ARRAYS, 1'b0);
      apply_upset(upset);
      degraded_by_array[upset.array]++;
      degraded_upsets++;
      $display("progress: cycle %0d upset in %s", run_cycles, upset.place);
    end
  endtask

  // Mid-run events of each test
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    find_arrays();
    if (error_count > 0) return;
    if (name == "ecc_degraded") begin
      degraded();
      return;
    end
    if (name == "ecc_healthy") return;
    wait_init_done();
    while (running() && (committed_uops < 3000 || run_cycles < 4000)) @(posedge clk);
    if (!running()) return;
    case (name)
      "ecc_btb_double": begin
        steps_planned = 1;
        btb_double();
      end
      "ecc_btb_single": begin
        steps_planned = 3;
        btb_single();
      end
      "ecc_retire_count": begin
        steps_planned = 4;
        retire_count();
      end
      "ecc_retire_repeat": begin
        steps_planned = 4;
        retire_repeat();
      end
      "ecc_upsets": begin
        steps_planned = 1;
        upsets();
      end
      default: ;
    endcase
    extend_loop = 0;
    extend_passes = 0;
    if (running() && name != "ecc_retire_repeat") begin
      require(!safe_seen, "the unit stayed out of safe state");
      require(sm_safe_state === 1'b0, "ifu_sm_safe_state is low");
    end
  endtask

  // End-of-test requirements
  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      "ecc_healthy": require(measure_ended, "the measured stretch reached the end of the trace");
      "ecc_degraded": begin
        logic [3:0] retired;
        retired = degraded_no_retire ? 4'b0000 : 4'(DEGRADED_RETIRED);
        require(measure_ended, "the measured stretch reached the end of the trace");
        require(degraded_mask_valid && degraded_mask_read == retired,
                $sformatf("RETIRE read back %b without PSLVERR (%b%s)", retired, degraded_mask_read,
                          degraded_mask_valid ? "" : ", PSLVERR"));
        require(degraded_no_upsets ? degraded_upsets == 0 : degraded_upsets > 0,
                $sformatf("%s upsets injected (%0d)", degraded_no_upsets ? "no" : "some", degraded_upsets));
      end
      "ecc_upsets": begin
        require(steps_done == steps_planned, "every upset episode ran");
        require(episodes_done == UPSET_ROUNDS * ARRAYS,
                $sformatf("%0d upset episodes ran (%0d planned)", episodes_done, UPSET_ROUNDS * ARRAYS));
        require(counted_twice == 0, "no upset was counted twice");
        for (int array = 0; array < ARRAYS; array++)
          require(found[array] > 0, $sformatf("an upset in %s was found by a lookup (%0d injected)",
                                              array_name(array), injected[array]));
      end
      default:
        require(steps_done == steps_planned, $sformatf("every step ran (%0d of %0d)", steps_done, steps_planned));
    endcase
  endfunction

  // Cycle accounting and events of the measured stretch
  function automatic void print_window();
    /*verilator no_inline_task*/
    string label;
    label = $sformatf("ecc mode=%s kernel=%s commit_latency=%0d", test_name == "ecc_degraded" ? "degraded" : "healthy",
                      kernel_name, commit_latency);
    tb.cycle_probe.print_classes(label, measure_cycles[0], measure_cycles[1]);
    $display("window events: %s decode=%0d cache=%0d btb_writes=%0d btb_drop=%0d btb_force=%0d mispredict_branch=%0d mispredict_branch_taken=%0d mispredict_jump=%0d mispredict_call=%0d mispredict_indirect=%0d mispredict_indirect_call=%0d mispredict_return=%0d mispredict_none=%0d",
             label, PERF_COUNTER_WIDTH'(window_decode[1] - window_decode[0]),
             PERF_COUNTER_WIDTH'(window_cache[1] - window_cache[0]), window_btb_writes,
             PERF_COUNTER_WIDTH'(window_btb_drop[1] - window_btb_drop[0]),
             PERF_COUNTER_WIDTH'(window_btb_force[1] - window_btb_force[0]),
             window_mispredicts[CFI_BRANCH], window_taken_branches, window_mispredicts[CFI_JUMP], window_mispredicts[CFI_CALL],
             window_mispredicts[CFI_INDIRECT], window_mispredicts[CFI_CALL_INDIRECT], window_mispredicts[CFI_RETURN],
             window_mispredicts[CFI_NONE]);
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (!active) return;
    $display("ecc: %0d fault events, %0d upsets injected, %0d found, %0d with a report due by the port rules",
             events_total, episodes_done, found_total, due_count);
    if (test_name == "ecc_upsets")
      for (int array = 0; array < ARRAYS; array++)
        $display("ecc: %s injected %0d found %0d", array_name(array), injected[array], found[array]);
    if (test_name inside {"ecc_degraded", "ecc_healthy"}) begin
      longint unsigned uops, cycles;
      string arrays;
      arrays = "";
      for (int array = 0; array < ARRAYS; array++)
        if (degraded_by_array[array] > 0) arrays = {arrays, $sformatf(" %s:%0d", array_name(array), degraded_by_array[array])};
      if (!measure_ended) $display("measure: ecc mode=%s kernel=%s not reached", test_name == "ecc_degraded" ? "degraded" : "healthy",
                                   kernel_name);
      else begin
        uops = measure_uops[1] - measure_uops[0];
        cycles = measure_cycles[1] - measure_cycles[0];
        $display("measure: ecc mode=%s kernel=%s commit_latency=%0d passes=%0d uops=%0d cycles=%0d upc=%.3f retired=%s upsets=%0d",
                 test_name == "ecc_degraded" ? "degraded" : "healthy", kernel_name, commit_latency, passes, uops,
                 cycles, cycles > 0 ? real'(uops) / real'(cycles) : 0.0,
                 test_name == "ecc_healthy" ? "none" : degraded_mask_valid ? $sformatf("%b", degraded_mask_read) : "unreadable",
                 degraded_upsets);
        if (degraded_upsets > 0) $display("upsets by array:%s", arrays);
        print_window();
      end
    end
  endfunction

endmodule
