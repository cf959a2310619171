// Safety controller tests: safe state, BIST, review cases and fault events

module kh_safety_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    itlb_req_valid,
    input logic                    itlb_req_ready,
    input logic [    PC_WIDTH-1:0] itlb_req_vaddr,
    input logic                    l1i_req_valid,
    input logic                    l1i_req_ready,
    input logic                    l1i_resp_valid,
    input logic                    redirect_valid,
    input backend_redirect_t       redirect,
    input logic                    safe_state
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned ENTRY_LIMIT = 64;
  localparam int unsigned RECENT_WINDOWS = 4;
  localparam int unsigned ENTRY_BUDGET = 11;
  localparam int unsigned PASS_OPERATIONS = 57_280;
  localparam int unsigned SLICES = 92;
  localparam int unsigned SPARE_SLOTS = 10;
  localparam int unsigned FAST_INTERVAL = 1024;
  localparam int unsigned RESET_INTERVAL = 40_960;
  localparam longint unsigned PASS_LIMIT = 4_194_304;
  localparam real LOSS_LIMIT = 0.02;
  localparam int unsigned SOURCE_BIMODAL = 2;
  localparam int unsigned SOURCE_BTB = 1;
  localparam int unsigned SOURCE_ERROR_LIMIT = 11;
  localparam int unsigned SOURCE_REQUEST = 13;
  localparam int unsigned SOURCE_PIN = 14;
  localparam int unsigned DETECTED = 1;
  localparam int unsigned RETIRED = 2;
  localparam int unsigned FATAL = 3;
  localparam logic [APB_ADDR_WIDTH-1:0] SAFE_CONTROL_OFFSET = 12'h00C;
  localparam string BIMODAL_BANK0 = "tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram";
  localparam string BIMODAL_BANK1 = "tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram";

  string active_test;
  bit busy;
  bit finished;
  int unsigned checks;

  // Cycle count and port observations
  longint unsigned cycle;
  longint unsigned safe_rise_cycle;
  longint unsigned safe_fall_cycle;
  longint unsigned request_access_cycle;
  longint unsigned apb_access_cycle;
  longint unsigned request_start_cycle;
  longint unsigned pin_rise_cycle;
  longint unsigned last_redirect_cycle;
  backend_redirect_t last_redirect;
  bit last_safe;
  bit last_pin;
  bit itlb_held;
  bit in_safe_fetch;
  bit first_request_seen;
  longint unsigned first_request_cycle;
  logic [PC_WIDTH-1:0] first_request_vaddr;
  bit window_awaiting;
  logic [PC_WIDTH-1:0] recent_windows[$];
  bit redirect_since_request;
  logic [PC_WIDTH-1:0] previous_window;
  bit reenable_since_entry;
  longint unsigned pin_low_since;
  logic [PERF_COUNTER_WIDTH-1:0] cache_count_at_entry;
  int unsigned safe_requests;
  int unsigned sequence_breaks;
  int unsigned fetch_faults;
  int unsigned exits_checked;
  int unsigned exit_pending_flush_check;

  // Latencies from each trigger to the first safe-state iTLB request
  typedef struct {
    string           trigger;
    longint unsigned cycles;
  } latency_t;
  latency_t latencies[$];

  // Targets of direct jumps, by window
  logic [PC_WIDTH-1:0] jump_targets[logic [PC_WIDTH-1:0]][$];
  bit jump_map_built;

  // Results of the longer tests
  int unsigned trials_done;
  int unsigned ras_trials;
  int unsigned slice_redirects;
  int redirect_offsets_hit[int];
  longint unsigned pass_cycles;
  real loss_bound;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"safe_request", "safe_pin", "safe_bist_fault", "safe_error_limit", "safe_r3_redirect",
                        "safe_r10_full", "bist_r8_btb_way", "bist_r9_upset", "bist_slice_redirect", "bist_full_pass",
                        "bist_loss", "bist_pass_reset", "bist_pass_baseline", "sm_order"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    busy = 1;
    tb.trace_length = 60000;
    mispredict_max_delay = 8;
    if (name inside {"bist_loss", "bist_pass_reset", "bist_pass_baseline"}) begin
      l1i_max_latency = 2;
      l1i_ready_percent = 100;
      itlb_max_latency = 1;
      itlb_ready_percent = 100;
      mispredict_max_delay = 20;
      commit_latency = 6;
    end
    if (name == "bist_r8_btb_way") tb.trace_length = 150000;
    return 1;
  endfunction

  // Kernel trace replayed until it has at least the given length, each pass entered by a flush
  function automatic void replay_kernel(int least);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pass[$];
    tb.kernel_program();
    pass = trace;
    while (trace.size() < least) begin
      flush_after[trace.size() - 1] = 1;
      foreach (pass[i]) trace.push_back(pass[i]);
    end
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    int least;
    if (!is_test(name)) return 0;
    load();
    case (name)
      "bist_loss": tb.kernel_program();
      "bist_pass_reset", "bist_pass_baseline": begin
        least = 20_000_000;
        void'($value$plusargs("pass_instructions=%d", least));
        replay_kernel(least);
      end
      "safe_r3_redirect": tb.random_program(tb.make_mix(30, 20, 0, 60), 0);
      default: tb.random_program(tb.make_mix(30, 12, 0, 70), 0);
    endcase
    return 1;
  endfunction

  function automatic void build_jump_map();
    /*verilator no_inline_task*/
    if (jump_map_built) return;
    jump_map_built = 1;
    foreach (code[i]) begin
      uop_t uop;
      logic [PC_WIDTH-1:0] target;
      uop = kh_ref_pkg::expected_uop(code[i].pc);
      if (!(uop.cfi inside {CFI_JUMP, CFI_CALL}) || uop.trap) continue;
      target = code[i].pc + {{(PC_WIDTH - 32) {uop.imm[31]}}, uop.imm[31:0]};
      jump_targets[window_base(code[i].pc)].push_back(window_base(target));
      jump_targets[window_base(code[i].pc + 2)].push_back(window_base(target));
    end
  endfunction

  function automatic bit jump_from_recent(logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    foreach (recent_windows[i]) if (jump_from(recent_windows[i], target)) return 1;
    return 0;
  endfunction

  function automatic bit jump_from(logic [PC_WIDTH-1:0] window, logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    if (!jump_targets.exists(window)) return 0;
    for (int i = 0; i < jump_targets[window].size(); i++) if (jump_targets[window][i] == target) return 1;
    return 0;
  endfunction

  // Port observation: triggers, the first safe-state request, one window in flight, sequential
  // windows, and the conditions of every exit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_safe = 0;
      itlb_held = 0;
      in_safe_fetch = 0;
      window_awaiting = 0;
      reenable_since_entry = 0;
      exit_pending_flush_check = 0;
    end else begin
      bit pin;
      cycle++;
      pin = tb.sm_ifu_safe_request_async === 1'b1;
      if (pin && !last_pin) pin_rise_cycle = cycle - 1;
      if (!pin && last_pin) pin_low_since = cycle - 1;
      last_pin = pin;

      if (tb.apb_ifu_psel && tb.apb_ifu_penable) apb_access_cycle = cycle - 1;
      if (tb.apb_ifu_psel && tb.apb_ifu_penable && tb.apb_ifu_pwrite && tb.apb_ifu_paddr == SAFE_CONTROL_OFFSET
          && tb.apb_ifu_pstrb == 4'b1111) begin
        if (tb.apb_ifu_pwdata[0]) request_access_cycle = cycle - 1;
        if (tb.apb_ifu_pwdata[1] && last_safe) reenable_since_entry = 1;
      end

      if (redirect_valid) begin
        last_redirect_cycle = cycle - 1;
        last_redirect = redirect;
        redirect_since_request = 1;
      end

      // Entry
      if (safe_state && !last_safe) begin
        safe_rise_cycle = cycle - 1;
        in_safe_fetch = 1;
        first_request_seen = 0;
        window_awaiting = 0;
        recent_windows.delete();
        reenable_since_entry = 0;
        build_jump_map();
      end

      // Safe-state requests; a request in the restart cycle itself still belongs to the old path
      if (in_safe_fetch && itlb_req_valid && !itlb_held && cycle - 1 > safe_rise_cycle) begin
        if (!first_request_seen) begin
          first_request_seen = 1;
          first_request_cycle = cycle - 1;
          first_request_vaddr = itlb_req_vaddr;
        end else if (safe_state) begin
          // A decoder redirect for a jump in an earlier window can come while later windows are out
          if (window_awaiting && !redirect_since_request && !jump_from_recent(itlb_req_vaddr))
            fetch_fault($sformatf("cycle %0d: safe-state iTLB request for %h while the window %h has no L1I answer yet",
                           cycle - 1, itlb_req_vaddr, previous_window));
          if (!redirect_since_request && itlb_req_vaddr != previous_window + WINDOW_BYTES && itlb_req_vaddr != previous_window
              && !jump_from_recent(itlb_req_vaddr)) begin
            sequence_breaks++;
            fetch_fault($sformatf("cycle %0d: safe-state iTLB request for %h after window %h is neither the next window nor a jump target",
                           cycle - 1, itlb_req_vaddr, previous_window));
          end
        end
        safe_requests++;
      end
      if (itlb_req_valid && !itlb_held) request_start_cycle = cycle - 1;
      // A request presented before the last redirect belongs to the old path, and its handshake
      // starts no window of the new one
      if (in_safe_fetch && first_request_seen && itlb_req_valid && itlb_req_ready
          && !(redirect_since_request && request_start_cycle <= last_redirect_cycle)) begin
        if (redirect_since_request) recent_windows.delete();
        recent_windows.push_back(itlb_req_vaddr);
        if (recent_windows.size() > RECENT_WINDOWS) void'(recent_windows.pop_front());
        previous_window = itlb_req_vaddr;
        window_awaiting = 1;
        redirect_since_request = 0;
      end
      if (l1i_resp_valid) window_awaiting = 0;
      itlb_held = itlb_req_valid && !itlb_req_ready;

      // Safe state: no uop from the micro-op cache. The counter lags the delivery queue by two
      // cycles, so the count is taken three cycles after the restart.
      if (safe_state && cycle - 1 == safe_rise_cycle + 3) cache_count_at_entry = tb.probe.cache_count;
      if (safe_state && cycle - 1 > safe_rise_cycle + 30 && tb.probe.cache_count != cache_count_at_entry) begin
        fail($sformatf("cycle %0d: the micro-op cache delivered uops in safe state (%0d since the entry in cycle %0d)",
                       cycle - 1, tb.probe.cache_count - cache_count_at_entry, safe_rise_cycle));
        cache_count_at_entry = tb.probe.cache_count;
      end

      // Exit
      if (!safe_state && last_safe) begin
        safe_fall_cycle = cycle - 1;
        in_safe_fetch = 0;
        exits_checked++;
        if (!reenable_since_entry)
          fail($sformatf("cycle %0d: safe state left with no REENABLE written since the entry", cycle - 1));
        // A rise still inside the two synchronizer flops cannot stop the exit
        if ((pin && cycle - 1 > pin_rise_cycle + 2) || (!pin && cycle - 1 < pin_low_since + 2))
          fail($sformatf("cycle %0d: safe state left while the pin is high or within its synchronizer", cycle - 1));
        if (safe_fall_cycle - safe_rise_cycle < PASS_OPERATIONS)
          fail($sformatf("cycle %0d: safe state left %0d cycles after entry, shorter than a BIST pass of %0d operations",
                         cycle - 1, safe_fall_cycle - safe_rise_cycle, PASS_OPERATIONS));
        exit_pending_flush_check = 3;
      end
      if (exit_pending_flush_check > 0) begin
        exit_pending_flush_check--;
        if (exit_pending_flush_check == 0) check_cache_empty("two cycles after the exit");
      end
      last_safe = safe_state;
    end
  end

  // Diagnosis only: +safe_fetch_notes prints the safe-state fetch faults instead of failing on them,
  // so that the other checks of a test can be seen on a design without safe-state fetch
  function automatic void fetch_fault(string message);
    /*verilator no_inline_task*/
    fetch_faults++;
    // Other tests inject L1I errors and faults whose refetches these rules do not model
    if (active_test == "") return;
    if ($test$plusargs("safe_fetch_notes")) $display("note: %s", message);
    else fail(message);
  endfunction

  function automatic void check_cache_empty(string when);
    /*verilator no_inline_task*/
    int lines = 0;
    for (int set = 0; set < UOP_CACHE_SETS; set++)
      for (int way = 0; way < UOP_CACHE_WAYS; way++)
        if (tb.probe.valid_flop(set, way, 0) && tb.probe.valid_flop(set, way, 1)) lines++;
    checks++;
    if (lines > 0) fail($sformatf("%0d micro-op cache lines still valid %s, the exit must flush the cache", lines, when));
  endfunction

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic rd(string register, output logic [31:0] value, input bit now = 0);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of(register), value, now);
  endtask

  task automatic wr(string register, logic [31:0] value, input bit now = 0);
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of(register), value, 4'b1111, now);
  endtask

  task automatic field(string register, string name, output logic [31:0] value);
    /*verilator no_inline_task*/
    logic [31:0] raw;
    rd(register, raw);
    value = get(raw, register, name);
  endtask

  function automatic void expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    /*verilator no_inline_task*/
    checks++;
    if (seen !== expected) fail($sformatf("%s: read %0h, expected %0h", what, seen, expected));
  endfunction

  // Poll a field until it holds a value; false after the limit
  logic [31:0] last_polled;

  task automatic wait_field(string register, string name, logic [31:0] expected, longint unsigned limit,
                            output bit seen, input int step = 16);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start = cycle;
    seen = 0;
    while (cycle - start < limit && error_count == 0) begin
      field(register, name, value);
      last_polled = value;
      if (value == expected) begin
        seen = 1;
        return;
      end
      wait_cycles(step);
    end
  endtask

  task automatic require_field(string register, string name, logic [31:0] expected, longint unsigned limit, string what);
    /*verilator no_inline_task*/
    bit seen;
    wait_field(register, name, expected, limit, seen);
    checks++;
    if (!seen) fail($sformatf("%s: %s.%s did not reach %0h within %0d cycles (last read %0h)", what, register, name,
                              expected, limit, last_polled));
  endtask

  // Wait for the first safe-state request and record its latency from a trigger
  task automatic measure_entry(string trigger, longint unsigned trigger_cycle);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!(in_safe_fetch && first_request_seen) && cycle - start < 2000) @(posedge clk);
    if (!(in_safe_fetch && first_request_seen)) begin
      fail($sformatf("%s: no safe-state iTLB request within 2000 cycles", trigger));
      return;
    end
    begin
      latency_t entry;
      entry.trigger = trigger;
      entry.cycles = first_request_cycle - trigger_cycle;
      latencies.push_back(entry);
      $display("progress: %s: safe state at cycle %0d, first safe-state iTLB request for %h at cycle %0d, %0d cycles after the trigger",
               trigger, safe_rise_cycle, first_request_vaddr, first_request_cycle, entry.cycles);
      checks++;
      if (entry.cycles > ENTRY_LIMIT)
        fail($sformatf("%s: safe-state entry took %0d cycles to the first iTLB request, the limit is %0d", trigger,
                       entry.cycles, ENTRY_LIMIT));
    end
  endtask

  // Wait for the monitor to see the safe-state rise that a register read already showed, so that
  // its cycle is known before it is passed on as the trigger
  task automatic wait_safe_rise();
    /*verilator no_inline_task*/
    for (int wait_cycle = 0; wait_cycle < 8 && !in_safe_fetch; wait_cycle++) @(posedge clk);
    #0.1;
  endtask

  task automatic enter_by_request(string trigger);
    /*verilator no_inline_task*/
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    #0.1;
    measure_entry(trigger, request_access_cycle);
  endtask

  task automatic wait_init(int interval = FAST_INTERVAL);
    /*verilator no_inline_task*/
    wr("SLICE_INTERVAL", interval);
    require_field("STATUS", "INIT_DONE", 1, 3000, "init sweep");
  endtask

  // Passes counted by BIST_STATUS.PASSES
  task automatic wait_passes(int passes, longint unsigned limit, output bit reached);
    /*verilator no_inline_task*/
    logic [31:0] first, now_value;
    longint unsigned start = cycle;
    field("BIST_STATUS", "PASSES", first);
    reached = 0;
    while (cycle - start < limit && error_count == 0) begin
      wait_cycles(256);
      field("BIST_STATUS", "PASSES", now_value);
      if (16'(now_value - first) >= passes) begin
        reached = 1;
        return;
      end
    end
  endtask

  // Exit after REENABLE and a clean pass, with the checks of the port observer
  task automatic reenable_and_exit(string label);
    /*verilator no_inline_task*/
    bit seen;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    require_field("SAFE_STATUS", "SAFE_STATE", 0, 3 * (PASS_OPERATIONS + 20000), {label, ": exit"});
  endtask

  // Safe state by register, the exit rules, and safe-state fetch
  task automatic request_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit reached;
    longint unsigned before_write;
    wait_init();
    wait_cycles(3000);
    $display("progress: REENABLE before the entry, which must not count");
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    enter_by_request("register request");
    field("SAFE_STATUS", "SOURCE", value);
    expect_value("SAFE_STATUS.SOURCE after a register request", value, SOURCE_REQUEST);
    field("SAFE_STATUS", "REENABLE", value);
    expect_value("SAFE_STATUS.REENABLE after the entry", value, 0);

    $display("progress: one pass in safe state without REENABLE");
    wait_passes(2, 4 * PASS_OPERATIONS, reached);
    checks++;
    if (!reached) fail("no two BIST passes ended within four pass lengths in safe state");
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE after passes without REENABLE", value, 1);
    field("SAFE_STATUS", "CLEAN_PASS", value);
    expect_value("SAFE_STATUS.CLEAN_PASS after a clean pass", value, 1);

    $display("progress: REENABLE with the clean pass done");
    before_write = cycle;
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_cycles(10);
    checks++;
    if (safe_state || safe_fall_cycle < before_write)
      fail("safe state not left within 10 cycles of REENABLE after a clean pass");
    wait_cycles(3000);
    checks++;
    if (tb.probe.cache_count == cache_count_at_entry)
      fail("the micro-op cache delivered nothing in 3000 cycles after the exit");
  endtask

  // Safe state by pin; the exit waits for the pin
  task automatic pin_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit reached;
    wait_init();
    wait_cycles(3000);
    tb.safety.set_pin(1);
    @(posedge clk);
    #0.1;
    measure_entry("pin", pin_rise_cycle);
    field("SAFE_STATUS", "SOURCE", value);
    expect_value("SAFE_STATUS.SOURCE after the pin", value, SOURCE_PIN);
    field("STATUS", "PIN", value);
    expect_value("STATUS.PIN with the pin high", value, 1);
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_passes(2, 4 * PASS_OPERATIONS, reached);
    checks++;
    if (!reached) fail("no two BIST passes ended in safe state");
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE with the pin high after a clean pass and REENABLE", value, 1);
    tb.safety.set_pin(0);
    wait_cycles(10);
    checks++;
    if (safe_state) fail("safe state not left within 10 cycles of the pin falling");
    tb.safety.release_pin();
    wait_cycles(2000);
  endtask

  // BIST hard fault in the bimodal table: safe state, held while the bit stays stuck
  task automatic bist_fault_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit reached;
    bit seen;
    wait_init();
    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.stick_bit(5, 1, 1'b0);
    $display("progress: bimodal bank 0 row 5 bit 1 stuck at 0");
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, 60 * FAST_INTERVAL, seen, 64);
    checks++;
    if (!seen) begin
      fail("no safe state after a stuck bit in the bimodal table");
      return;
    end
    wait_safe_rise();
    measure_entry("BIST hard fault, from the safe-state output", safe_rise_cycle);
    field("SAFE_STATUS", "SOURCE", value);
    expect_value("SAFE_STATUS.SOURCE after the bimodal hard fault", value, SOURCE_BIMODAL);
    rd("BIST_FAULT", value);
    expect_value("BIST_FAULT.VALID", get(value, "BIST_FAULT", "VALID"), 1);
    expect_value("BIST_FAULT.ARRAY", get(value, "BIST_FAULT", "ARRAY"), SOURCE_BIMODAL);
    expect_value("BIST_FAULT.BANK", get(value, "BIST_FAULT", "BANK"), 0);
    expect_value("BIST_FAULT.ROW", get(value, "BIST_FAULT", "ROW"), 5);
    expect_value("BIST_FAULT.BIT", get(value, "BIST_FAULT", "BIT"), 1);
    field("ERROR_STATUS_0", "BIMODAL", value);
    expect_value("ERROR_STATUS_0.BIMODAL fatal bit", value & 4'b1000, 4'b1000);

    $display("progress: REENABLE with the bit still stuck");
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_passes(1, 3 * PASS_OPERATIONS, reached);
    checks++;
    if (!reached) fail("BIST passes stopped in safe state");
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE with a stuck bit", value, 1);
    field("SAFE_STATUS", "CLEAN_PASS", value);
    expect_value("SAFE_STATUS.CLEAN_PASS with a stuck bit", value, 0);
    field("SAFE_STATUS", "REENABLE", value);
    expect_value("SAFE_STATUS.REENABLE after a hard fault in safe state", value, 0);

    $display("progress: bit released, exit after a clean pass");
    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.release_bit(5, 1);
    wr("BIST_FAULT", field_bits("BIST_FAULT", "VALID"));
    field("BIST_FAULT", "VALID", value);
    expect_value("BIST_FAULT.VALID after writing 1", value, 0);
    reenable_and_exit("after the stuck bit was released");
    wait_cycles(2000);
  endtask

  // Parity upsets until DETECTED reaches its limit
  task automatic error_limit_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit seen;
    kh_ram_registry_pkg::ram_handle banks[2];
    wait_init();
    wait_cycles(2000);
    wr("ERROR_LIMIT", 32'h0004_0000);
    banks[0] = kh_ram_registry_pkg::lookup(BIMODAL_BANK0);
    banks[1] = kh_ram_registry_pkg::lookup(BIMODAL_BANK1);
    if (banks[0] == null || banks[1] == null) begin
      fail("bimodal banks not in the RAM registry");
      return;
    end
    foreach (banks[bank])
      for (int row = 0; row < banks[bank].depth; row++) begin
        kh_ram_registry_pkg::word_t bits = banks[bank].peek(row);
        bits[0] ^= 1'b1;
        banks[bank].poke(row, bits);
      end
    $display("progress: one bit flipped in every bimodal row");
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, 5000, seen, 8);
    checks++;
    if (!seen) begin
      fail("no safe state with DETECTED_LIMIT 4 after parity upsets");
      return;
    end
    wait_safe_rise();
    measure_entry("error limit, from the safe-state output", safe_rise_cycle);
    field("SAFE_STATUS", "SOURCE", value);
    expect_value("SAFE_STATUS.SOURCE at the error limit", value, SOURCE_ERROR_LIMIT);
    field("ERROR_COUNT", "DETECTED", value);
    checks++;
    if (value < 4) fail($sformatf("ERROR_COUNT.DETECTED is %0d at the limit of 4", value));
    field("ERROR_STATUS_1", "ERROR_LIMIT", value);
    expect_value("ERROR_STATUS_1.ERROR_LIMIT fatal bit", value & 4'b1000, 4'b1000);
  endtask

  // R3: a request in each of the 20 cycles after a back-end redirect, half of them after a
  // mispredicted return, whose redirect repairs the return stack
  task automatic r3_test();
    for (int k = 1; k <= 20; k++) begin
      bit prefer_return = k % 2 == 0;
      bit done_trial = 0;
      int attempts = 0;
      while (!done_trial && error_count == 0 && attempts < 50) begin
        longint unsigned predicted;
        attempts++;
        // Assert reset away from a clock edge, as the outputs must fall with it
        #0.7;
        tb.apply_reset(3);
        wait_init();
        wait_cycles(500);
        // Find a redirect that the back end will drive in the next cycle
        begin
          longint unsigned start = cycle;
          bit found = 0;
          while (!found && cycle - start < 20000) begin
            @(negedge clk);
            if (tb.backend.mispredict_pending && tb.backend.cycle + 1 >= tb.backend.mispredict_cycle
                && tb.backend.mode == tb.backend.MODE_WRONG_PATH
                && (!prefer_return || cycle - start > 10000 || tb.backend.mispredict_redirect.cfi == CFI_RETURN))
              found = 1;
          end
          if (!found) continue;
        end
        predicted = cycle + 1;
        repeat (k) @(posedge clk);
        tb.apb.write_strobe(offset_of("SAFE_CONTROL"), field_bits("SAFE_CONTROL", "REQUEST"), 4'b1111, 1);
        #0.1;
        if (last_redirect_cycle != predicted || request_access_cycle != predicted + k) begin
          $display("progress: R3 trial %0d: redirect expected in cycle %0d, seen in %0d; request in %0d; retried",
                   k, predicted, last_redirect_cycle, request_access_cycle);
          continue;
        end
        measure_entry($sformatf("request %0d cycles after a back-end redirect (%s)", k, last_redirect.cfi.name()),
                      request_access_cycle);
        if (last_redirect.cfi == CFI_RETURN) ras_trials++;
        wait_cycles(600);
        done_trial = 1;
        trials_done++;
      end
      if (!done_trial) fail($sformatf("R3 trial %0d found no redirect to place the request after", k));
    end
  endtask

  // R10: FTQ full of uncommitted entries, commit stalled, every fetch slot waiting on a slow L1I
  task automatic r10_test();
    /*verilator no_inline_task*/
    int unsigned saved_latency = l1i_max_latency;
    int unsigned saved_commit = commit_latency;
    wait_init();
    wait_cycles(3000);
    commit_latency = 100000;
    l1i_max_latency = 600;
    wait_cycles(400);
    $display("progress: commit stalled for 400 cycles, L1I answering in up to 600 cycles");
    enter_by_request("register request with the FTQ full and every fetch slot held");
    commit_latency = saved_commit;
    l1i_max_latency = saved_latency;
    foreach (tb.backend.commit_queue[i]) tb.backend.commit_queue[i].due = tb.backend.cycle + commit_latency;
    wait_cycles(3000);
  endtask

  // R8: a stuck bit in one BTB way retires the way through BIST, and later passes are clean
  task automatic r8_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] transients;
    bit reached;
    bit seen;
    longint unsigned from;
    wait_init();
    // Keep the corrected-error count from retiring the way before BIST finds the bit
    wr("WAY_LIMIT", 0);
    from = tb.safety.cycle;
    tb.dut.u_bpu.u_btb.g_bank[0].u_ram.stick_bit(7, kh_bpu_pkg::BTB_CODE_WIDTH * 2 + 20, 1'b0);
    $display("progress: BTB bank 0 row 7 way 2 bit 20 stuck at 0");
    wait_field("RETIRE", "MASK", 4'b0100, 8 * FAST_INTERVAL, seen, 32);
    checks++;
    if (!seen) begin
      field("RETIRE", "MASK", value);
      fail($sformatf("BTB way 2 not retired by BIST (RETIRE.MASK %b)", value[3:0]));
      return;
    end
    rd("BIST_FAULT", value);
    expect_value("BIST_FAULT.ARRAY for the BTB way", get(value, "BIST_FAULT", "ARRAY"), SOURCE_BTB);
    expect_value("BIST_FAULT.ROW for the BTB way", get(value, "BIST_FAULT", "ROW"), 7);
    expect_value("BIST_FAULT.BIT for the BTB way", get(value, "BIST_FAULT", "BIT"), kh_bpu_pkg::BTB_CODE_WIDTH * 2 + 20);
    field("ERROR_STATUS_0", "BTB", value);
    expect_value("ERROR_STATUS_0.BTB retired bit, no fatal bit", value & 4'b1100, 4'b0100);
    field("BIST_STATUS", "TRANSIENTS", transients);
    $display("progress: way 2 retired, waiting for two passes");
    wait_passes(2, 2 * (SLICES + SPARE_SLOTS) * FAST_INTERVAL + 4 * FAST_INTERVAL, reached);
    checks++;
    if (!reached) fail("two BIST passes did not end after the retirement");
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE after a retired way", value, 0);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after a retired way", value, 0);
    field("RETIRE", "MASK", value);
    expect_value("RETIRE.MASK after later passes", value, 4'b0100);
    field("BIST_STATUS", "TRANSIENTS", value);
    expect_value("BIST_STATUS.TRANSIENTS over the later passes", value, transients);
    checks++;
    if (tb.safety.count_events(SOURCE_BTB, RETIRED, from) != 1)
      fail($sformatf("%0d BTB retired events sent, expected 1", tb.safety.count_events(SOURCE_BTB, RETIRED, from)));
  endtask

  // Slice number of the running slice, or -1
  task automatic running_slice(output int slice);
    /*verilator no_inline_task*/
    logic [31:0] status, slice_value;
    rd("STATUS", status);
    rd("BIST_SLICE", slice_value);
    slice = get(status, "STATUS", "BIST_RUNNING") ? int'(get(slice_value, "BIST_SLICE", "SLICE")) : -1;
  endtask

  // R9: an upset in the slice under test, and upsets that queue scrubs as the next slice starts
  task automatic r9_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    logic [31:0] transients;
    int slice;
    bit rerun_seen = 0;
    longint unsigned rerun_cycle;
    bit seen;
    kh_ram_registry_pkg::ram_handle banks[2];
    banks[0] = kh_ram_registry_pkg::lookup(BIMODAL_BANK0);
    banks[1] = kh_ram_registry_pkg::lookup(BIMODAL_BANK1);
    if (banks[0] == null || banks[1] == null) begin
      fail("bimodal banks not in the RAM registry");
      return;
    end
    wait_init();
    field("BIST_STATUS", "TRANSIENTS", transients);

    // Upset in every row of slice 16 while it runs
    do running_slice(slice); while (slice != 16 && cycle < 40 * FAST_INTERVAL && error_count == 0);
    if (slice != 16) begin
      fail("slice 16 never seen running");
      return;
    end
    wait_cycles(100);
    for (int row = 0; row < 64; row++) begin
      kh_ram_registry_pkg::word_t bits = banks[0].peek(row);
      bits[2] ^= 1'b1;
      banks[0].poke(row, bits);
    end
    $display("progress: bit 2 flipped in every row of slice 16 while it runs");
    for (int poll = 0; poll < 400 && !rerun_seen; poll++) begin
      rd("BIST_SLICE", value);
      if (get(value, "BIST_SLICE", "SLICE") == 16 && get(value, "BIST_SLICE", "RERUN")) begin
        rerun_seen = 1;
        rerun_cycle = apb_access_cycle;
      end
      wait_cycles(8);
    end
    checks++;
    if (!rerun_seen) fail("no rerun of slice 16 after an upset during its run");
    require_field("BIST_STATUS", "TRANSIENTS", transients + 1, 4 * FAST_INTERVAL, "transient after the rerun");
    field("ERROR_STATUS_0", "BIMODAL", value);
    expect_value("ERROR_STATUS_0.BIMODAL after a transient", value, 4'b0010);

    // Upsets in slice 17's rows (bank 0, rows 64 to 127) 40 cycles before its slot, one slot after the
    // rerun of slice 16, so that lookups queue scrubs that race its start
    while (cycle < rerun_cycle + FAST_INTERVAL - 40) @(posedge clk);
    for (int row = 64; row < 128; row++) begin
      kh_ram_registry_pkg::word_t bits = banks[0].peek(row);
      bits[0] ^= 1'b1;
      banks[0].poke(row, bits);
    end
    $display("progress: bit 0 flipped in every row of slice 17 before its start");
    wait_cycles(4 * FAST_INTERVAL);
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE after the upsets", value, 0);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after the upsets", value, 0);
    field("BIST_FAULT", "VALID", value);
    expect_value("BIST_FAULT.VALID after the upsets", value, 0);
  endtask

  // A back-end redirect placed around the cycle each slice goes offline
  task automatic slice_redirect_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned rise;
    int offsets[$] = '{-3, -2, -1, 0, 1, 2, 3};
    int last_slice = -1;
    longint unsigned previous_rise = 0;
    wait_init();
    wait_cycles(2000);
    for (int trial = 0; trial < 2 * offsets.size() && error_count == 0; trial++) begin
      bit running = 1;
      longint unsigned start = cycle;
      longint unsigned target;
      int slice;
      // Rise of BIST_RUNNING: reads in back-to-back access cycles, every other cycle
      while (running && cycle - start < 3 * FAST_INTERVAL) begin
        rd("STATUS", value, 1);
        running = get(value, "STATUS", "BIST_RUNNING");
      end
      while (!running && cycle - start < 3 * FAST_INTERVAL) begin
        rd("STATUS", value, 1);
        running = get(value, "STATUS", "BIST_RUNNING");
      end
      if (!running) begin
        fail("BIST_RUNNING did not rise within three slots");
        return;
      end
      // A read returns the value held at the start of its access cycle
      #0.1;
      rise = apb_access_cycle;
      if (previous_rise != 0)
        $display("progress: BIST_RUNNING rose in cycle %0d (+/- 1), %0d cycles after the rise measured before",
                 rise, rise - previous_rise);
      previous_rise = rise;
      running_slice(slice);
      target = longint'(rise) + FAST_INTERVAL + longint'(offsets[trial % offsets.size()]);
      $display("progress: slice %0d offline from cycle %0d, redirect planned in cycle %0d", slice, rise, target);
      while (cycle + 1 < target) @(negedge clk);
      directed_flush_cache = 1'b0;
      directed_flush_pending = 1;
      @(posedge clk);
      wait_cycles(4);
      if (redirect_valid || last_redirect_cycle >= target - 1) begin
        slice_redirects++;
        redirect_offsets_hit[int'(last_redirect_cycle) - int'(rise + FAST_INTERVAL)]++;
      end
      last_slice = slice;
    end
    wait_cycles(3 * FAST_INTERVAL);
    rd("BIST_SLICE", value);
    expect_value("BIST_SLICE.LATE after the redirects", get(value, "BIST_SLICE", "LATE"), 0);
    field("BIST_STATUS", "TRANSIENTS", value);
    expect_value("BIST_STATUS.TRANSIENTS after the redirects", value, 0);
    field("BIST_FAULT", "VALID", value);
    expect_value("BIST_FAULT.VALID after the redirects", value, 0);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after the redirects", value, 0);
  endtask

  // R14: one full pass at a compressed interval, every slice in order
  task automatic full_pass_test(int interval);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start;
    int expected_slice = 0;
    int last_seen = -1;
    int unsigned slices_seen = 0;
    bit ended = 0;
    wait_init(interval);
    start = cycle;
    while (!ended && cycle - start < (SLICES + SPARE_SLOTS + 2) * longint'(interval) && error_count == 0) begin
      wait_cycles(interval / 4);
      rd("BIST_SLICE", value);
      if (int'(get(value, "BIST_SLICE", "SLICE")) != last_seen) begin
        last_seen = get(value, "BIST_SLICE", "SLICE");
        if (last_seen != expected_slice)
          fail($sformatf("BIST slice %0d ran where slice %0d was due", last_seen, expected_slice));
        expected_slice = last_seen + 1;
        slices_seen++;
      end
      field("BIST_STATUS", "PASSES", value);
      if (value == 1) ended = 1;
    end
    pass_cycles = cycle - start;
    $display("BIST pass: %0d cycles at SLICE_INTERVAL %0d, %0d slices seen in order, limit %0d cycles at the reset interval",
             pass_cycles, interval, slices_seen, PASS_LIMIT);
    checks++;
    if (!ended) fail("the BIST pass did not end within the slots that the interval allows");
    if (slices_seen != SLICES) begin
      rd("STATUS", value);
      fail($sformatf("%0d slices seen in the pass, expected %0d; slice %0d last seen, BIST_RUNNING %0d", slices_seen,
                     SLICES, last_seen, get(value, "STATUS", "BIST_RUNNING")));
    end
    if (interval == RESET_INTERVAL && pass_cycles > PASS_LIMIT)
      fail($sformatf("BIST pass took %0d cycles, the limit is %0d", pass_cycles, PASS_LIMIT));
    if (pass_cycles > (SLICES + SPARE_SLOTS) * longint'(interval))
      fail($sformatf("BIST pass took %0d cycles, more than %0d slots", pass_cycles, SLICES + SPARE_SLOTS));
    rd("BIST_SLICE", value);
    expect_value("BIST_SLICE.LATE over the pass", get(value, "BIST_SLICE", "LATE"), 0);
    field("BIST_STATUS", "TRANSIENTS", value);
    expect_value("BIST_STATUS.TRANSIENTS over the pass", value, 0);
  endtask

  // Cycles to commit a share of the trace after reset, BIST disabled or at an interval
  task automatic timed_run(bit bist, int interval, int position, output longint unsigned cycles);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    if (!bist) wr("BIST_CONTROL", 0, 1);
    else wr("SLICE_INTERVAL", interval, 1);
    while (tb.backend.committed_position < position && error_count == 0 && rst_n) @(posedge clk);
    cycles = cycle - start;
  endtask

  // Throughput lost to BIST on a kernel at the compressed interval, and the bound it gives at the
  // reset interval: the measured cost per slot over the reset interval
  task automatic loss_test();
    longint unsigned baseline, with_bist;
    int position = trace.size() * 9 / 10;
    real per_slot;
    timed_run(0, 0, position, baseline);
    // Assert reset away from a clock edge, as the outputs must fall with it
    #0.7;
    tb.apply_reset(3);
    timed_run(1, FAST_INTERVAL, position, with_bist);
    per_slot = (real'(with_bist) - real'(baseline)) / (real'(with_bist) / FAST_INTERVAL);
    loss_bound = per_slot / RESET_INTERVAL;
    $display("BIST loss: %0d cycles without BIST, %0d with a slot every %0d cycles for %0d instructions; %.1f cycles a slot, %.3f %% at the reset interval against %.1f %%",
             baseline, with_bist, FAST_INTERVAL, position, per_slot, 100.0 * loss_bound, 100.0 * LOSS_LIMIT);
    checks++;
    if (loss_bound > LOSS_LIMIT)
      fail($sformatf("BIST loss bound %.3f %% at the reset interval is above %.1f %%", 100.0 * loss_bound, 100.0 * LOSS_LIMIT));
  endtask

  // Full pass at the reset interval under kernel load, and the baseline run it is compared with
  task automatic pass_reset_test(bit bist);
    /*verilator no_inline_task*/
    longint unsigned cycles;
    int position;
    if (bist) begin
      full_pass_test(RESET_INTERVAL);
      checks++;
      if (tb.backend.committed_position >= trace.size())
        fail("the replayed trace ended before the pass, so the loss cannot be measured; raise +pass_instructions");
      $display("BIST pass at the reset interval: %0d uops committed in %0d cycles since the end of reset",
               tb.backend.committed_position, cycle);
    end else begin
      if (!$value$plusargs("pass_position=%d", position)) begin
        fail("the baseline run needs +pass_position");
        return;
      end
      timed_run(0, 0, position, cycles);
      checks++;
      if (tb.backend.committed_position < position) fail($sformatf("the baseline run stopped before uop %0d", position));
      $display("BIST baseline: %0d uops committed in %0d cycles since the end of reset", position, cycle);
    end
    // End the run here rather than at the end of the replayed trace
    tb.backend.done = 1;
  endtask

  // Event order: events raised while ready is held low drain in rank order, and an unsent event
  // whose bit is cleared is dropped
  task automatic order_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned release_cycle;
    longint unsigned from;
    kh_ram_registry_pkg::ram_handle banks[2];
    wait_init();
    wait_cycles(3000);
    tb.safety.hold_ready = 1;
    banks[0] = kh_ram_registry_pkg::lookup(BIMODAL_BANK0);
    banks[1] = kh_ram_registry_pkg::lookup(BIMODAL_BANK1);
    foreach (banks[bank])
      if (banks[bank] != null)
        for (int row = 0; row < banks[bank].depth; row++) begin
          kh_ram_registry_pkg::word_t bits = banks[bank].peek(row);
          bits[1] ^= 1'b1;
          banks[bank].poke(row, bits);
        end
    for (int bank = 0; bank < kh_bpu_pkg::BTB_BANKS; bank++) begin
      kh_ram_registry_pkg::ram_handle ram;
      ram = kh_ram_registry_pkg::lookup($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", bank));
      if (ram == null) continue;
      for (int row = 0; row < ram.depth; row++) begin
        kh_ram_registry_pkg::word_t bits = ram.peek(row);
        bits[5] ^= 1'b1;
        ram.poke(row, bits);
      end
    end
    wait_cycles(2000);
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(50);
    tb.safety.set_pin(1);
    wait_cycles(50);
    tb.safety.set_pin(0);
    wait_cycles(200);
    rd("STATUS", value);
    expect_value("STATUS.EVENT_QUEUED with events held", get(value, "STATUS", "EVENT_QUEUED"), 1);
    expect_value("STATUS.FAULT_PENDING with detected and fatal status", get(value, "STATUS", "FAULT_PENDING"), 1);
    checks++;
    if (tb.ifu_sm_fault_pending !== 1'b1) fail("ifu_sm_fault_pending low with detected and fatal status set");
    release_cycle = tb.safety.cycle;
    tb.safety.ready_percent = 100;
    tb.safety.hold_ready = 0;
    wait_cycles(100);
    begin
      int unsigned drained;
      drained = tb.safety.show_events_since(release_cycle);
      checks++;
      if (drained < 4) fail($sformatf("%0d events drained, expected at least 4", drained));
    end
    tb.safety.check_drain_order(release_cycle, "drain after a hold");
    checks++;
    if (tb.safety.count_events(SOURCE_REQUEST, FATAL, release_cycle) != 1) fail("the request's fatal event was not sent once");
    if (tb.safety.count_events(SOURCE_PIN, FATAL, release_cycle) != 1) fail("the pin's fatal event was not sent once");

    // Pending follows the enabled sticky bits
    wr("ERROR_STATUS_0", '1);
    wr("ERROR_STATUS_1", '1);
    wait_cycles(3);
    checks++;
    if (tb.ifu_sm_fault_pending !== 1'b0) fail("ifu_sm_fault_pending high with every sticky bit cleared");

    // An unsent event whose bit is cleared is dropped; the one on the port is still sent
    tb.safety.hold_ready = 1;
    wait_cycles(2);
    tb.safety.set_pin(1);
    wait_cycles(50);
    tb.safety.set_pin(0);
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_cycles(20);
    wr("ERROR_STATUS_1", field_bits("ERROR_STATUS_1", "REQUEST"));
    from = tb.safety.cycle;
    tb.safety.hold_ready = 0;
    wait_cycles(100);
    checks++;
    if (tb.safety.count_events(SOURCE_PIN, FATAL, from) != 1) fail("the pin event held on the port was not sent");
    if (tb.safety.count_events(SOURCE_REQUEST, FATAL, from) != 0) fail("a request event whose bit was cleared was sent");
    tb.safety.release_pin();
    tb.safety.ready_percent = 50;
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    case (name)
      "safe_request": request_test();
      "safe_pin": pin_test();
      "safe_bist_fault": bist_fault_test();
      "safe_error_limit": error_limit_test();
      "safe_r3_redirect": r3_test();
      "safe_r10_full": r10_test();
      "bist_r8_btb_way": r8_test();
      "bist_r9_upset": r9_test();
      "bist_slice_redirect": slice_redirect_test();
      "bist_full_pass": full_pass_test(FAST_INTERVAL);
      "bist_loss": loss_test();
      "bist_pass_reset": pass_reset_test(1);
      "bist_pass_baseline": pass_reset_test(0);
      "sm_order": order_test();
      default: ;
    endcase
    // The checks are done, so the rest of the trace need not run
    tb.backend.done = 1;
    finished = 1;
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    longint unsigned worst = 0;
    if (!is_test(name)) return;
    require(finished, "the safety sequence ran to its end");
    require(checks > 0, "safety results were compared");
    foreach (latencies[i]) if (latencies[i].cycles > worst) worst = latencies[i].cycles;
    case (name)
      "safe_request", "safe_pin", "safe_bist_fault", "safe_error_limit", "safe_r10_full":
        require(latencies.size() == 1, "one safe-state entry measured");
      "safe_r3_redirect": begin
        require(trials_done == 20, "20 trials after back-end redirects");
        require(ras_trials > 0, "a trial after a mispredicted return");
      end
      "bist_slice_redirect": require(redirect_offsets_hit.num() >= 5, "redirects at five or more offsets around a slice start");
      default: ;
    endcase
    if (name inside {"safe_request", "safe_pin", "safe_bist_fault"}) require(exits_checked == 1, "one exit from safe state");
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    longint unsigned worst = 0;
    if (active_test == "") return;
    foreach (latencies[i]) if (latencies[i].cycles > worst) worst = latencies[i].cycles;
    if (latencies.size() > 0)
      $display("safe-state entry: %0d entries measured, longest %0d cycles to the first iTLB request, against the requirement of %0d (budget %0d)",
               latencies.size(), worst, ENTRY_LIMIT, ENTRY_BUDGET);
    $display("safe state: %0d safe-state iTLB requests, %0d fetch faults, %0d exits checked, %0d values compared",
             safe_requests, fetch_faults, exits_checked, checks);
    if (active_test == "safe_r3_redirect") $display("R3: %0d trials, %0d after a mispredicted return", trials_done, ras_trials);
    if (active_test == "bist_slice_redirect") begin
      $display("slice-start redirects: %0d placed", slice_redirects);
      foreach (redirect_offsets_hit[offset]) $display("  offset %0d from the slot's predicted start: %0d", offset, redirect_offsets_hit[offset]);
    end
  endfunction

endmodule
