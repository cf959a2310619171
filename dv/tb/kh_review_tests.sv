// Safety review cases at the top level

module kh_review_tests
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

  localparam int unsigned ENTRY_LIMIT = 64;
  localparam int unsigned SOURCE_REQUEST = 13;
  localparam int unsigned SOURCE_PIN = 14;
  localparam int unsigned SOURCE_BIMODAL = 2;
  localparam int unsigned RETIRED = 2;
  localparam int unsigned FAST_INTERVAL = 1024;
  localparam longint unsigned CLEAN_PASS_LIMIT = 200_000;
  localparam longint unsigned PASS_LIMIT = 70_000;
  localparam longint unsigned FIND_LIMIT = 6000;
  localparam longint unsigned WAY_DECAY_PERIOD = 32_768;
  localparam int unsigned WAY_LIMIT_RESET = 64;
  localparam int unsigned RACE_TRIALS = 8;
  localparam int unsigned HOT_DEPTH = 64;
  localparam int unsigned DECAY_SPACING = 10_000;
  localparam longint unsigned DECAY_CYCLES = 4_000_000;
  localparam int unsigned BTB_WAYS = kh_bpu_pkg::BTB_WAYS;
  localparam int unsigned BTB_BANKS = kh_bpu_pkg::BTB_BANKS;
  localparam int unsigned CODE_WIDTH = kh_bpu_pkg::BTB_CODE_WIDTH;

  string active_test;
  bit busy;
  bit finished;
  int unsigned checks;
  longint unsigned cycle;
  longint unsigned reset_release_cycle;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"safe_exit_request", "safe_exit_pin", "safe_exit_bist_fault", "reg_race_rules", "bpu_hold_p0",
                        "way_decay"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    busy = 1;
    apb_permille = 0;
    safe_pin_permille = 0;
    mispredict_max_delay = 8;
    tb.trace_length = 200_000;
    if (name == "way_decay") begin
      mispredict_max_delay = 20;
      tb.trace_length = 20_000;
    end
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    if (name == "way_decay") decay_program();
    else tb.random_program(tb.make_mix(30, 12, 0, 70), 0);
    return 1;
  endfunction

  // Cycle count; a negedge sample sees the cycle that the last posedge started
  always @(posedge clk) cycle++;

  // Register access

  task automatic rd(string register, output logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.read_data(offset_of(register), value);
  endtask

  task automatic wr(string register, logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of(register), value);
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

  task automatic wait_cycles(longint unsigned cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_field(string register, string name, logic [31:0] expected, longint unsigned limit,
                            output bit seen, input int step = 16);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start = cycle;
    seen = 0;
    while (cycle - start < limit && error_count == 0) begin
      field(register, name, value);
      if (value == expected) begin
        seen = 1;
        return;
      end
      wait_cycles(step);
    end
  endtask

  task automatic require_field(string register, string name, logic [31:0] expected, longint unsigned limit,
                               string what);
    /*verilator no_inline_task*/
    bit seen;
    wait_field(register, name, expected, limit, seen);
    checks++;
    if (!seen) fail($sformatf("%s: %s.%s did not reach %0h within %0d cycles", what, register, name, expected, limit));
  endtask

  // Reset, then the init sweep at the fast slice interval
  task automatic restart_unit();
    tb.safety.set_pin(0);
    // Assert reset away from a clock edge, as the outputs must fall with it
    #0.7;
    tb.apply_reset(3);
    reset_release_cycle = cycle;
    wr("SLICE_INTERVAL", FAST_INTERVAL);
    require_field("STATUS", "INIT_DONE", 1, 3000, "init sweep");
  endtask

  // Port and probe observations, sampled mid-cycle

  // Safe-state level, its changes and the first safe-state iTLB request after a rise
  bit last_safe;
  bit itlb_held;
  longint unsigned safe_rise_cycle;
  longint unsigned safe_fall_cycle;
  int unsigned safe_rises;
  int unsigned safe_falls;
  bit request_after_rise;
  longint unsigned first_request_cycle;
  longint unsigned request_access_cycle;

  // FTQ full in the cycles before a safe-state rise
  longint unsigned ftq_full_cycle;

  // Synchronized pin, first high cycle after a low one
  bit last_sync_pin;
  longint unsigned sync_pin_rise_cycle;

  always @(negedge clk) begin
    if (!rst_n) begin
      last_safe = 0;
      itlb_held = 0;
      last_sync_pin = 0;
    end else begin
      bit safe;
      bit sync_pin;
      safe = tb.ifu_sm_safe_state === 1'b1;
      if (safe && !last_safe) begin
        safe_rise_cycle = cycle;
        safe_rises++;
        request_after_rise = 0;
      end
      if (!safe && last_safe) begin
        safe_fall_cycle = cycle;
        safe_falls++;
      end
      if (safe && !request_after_rise && cycle > safe_rise_cycle && tb.ifu_itlb_req_valid === 1'b1 && !itlb_held) begin
        request_after_rise = 1;
        first_request_cycle = cycle;
      end
      itlb_held = tb.ifu_itlb_req_valid === 1'b1 && tb.itlb_ifu_req_ready !== 1'b1;
      last_safe = safe;

      if (tb.apb_ifu_psel && tb.apb_ifu_penable && tb.apb_ifu_pwrite && tb.apb_ifu_pstrb == 4'b1111
          && tb.apb_ifu_paddr == offset_of("SAFE_CONTROL") && tb.apb_ifu_pwdata[0])
        request_access_cycle = cycle;

      if (tb.dut.ftq_bpu_ready === 1'b0) ftq_full_cycle = cycle;

      sync_pin = tb.dut.u_safety.pin_request === 1'b1;
      if (sync_pin && !last_sync_pin) sync_pin_rise_cycle = cycle;
      last_sync_pin = sync_pin;
    end
  end

  // Recent block starts written by P3, for upsets where lookups will read them
  logic [PC_WIDTH-1:0] hot_starts[$];

  always @(posedge clk) begin
    if (rst_n && tb.dut.bpu_ftq_write_valid_p3 === 1'b1) begin
      hot_starts.push_back(tb.dut.bpu_ftq_block_p3.start_pc);
      if (hot_starts.size() > HOT_DEPTH) void'(hot_starts.pop_front());
    end
  end

  // BTB rows through the RAM registry

  function automatic kh_ram_registry_pkg::ram_handle btb_bank(int bank);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    ram = kh_ram_registry_pkg::lookup($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", bank));
    if (ram == null) fail($sformatf("no BTB bank %0d in the RAM registry", bank));
    return ram;
  endfunction

  function automatic kh_ram_registry_pkg::word_t btb_row(int set);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    ram = btb_bank(set % BTB_BANKS);
    if (ram == null) return '0;
    return ram.peek(set / BTB_BANKS);
  endfunction

  // Flip one or two bits of a way; returns the corrupted row
  function automatic kh_ram_registry_pkg::word_t flip_btb(int set, int way, int first, int second = -1);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    kh_ram_registry_pkg::word_t bits;
    ram = btb_bank(set % BTB_BANKS);
    if (ram == null) return '0;
    bits = ram.peek(set / BTB_BANKS);
    bits[CODE_WIDTH*way+first] = ~bits[CODE_WIDTH*way+first];
    if (second >= 0) bits[CODE_WIDTH*way+second] = ~bits[CODE_WIDTH*way+second];
    ram.poke(set / BTB_BANKS, bits);
    $display("progress: cycle %0d flipped bit %0d%s of BTB set %0d way %0d", cycle, first,
             second >= 0 ? $sformatf(" and %0d", second) : "", set, way);
    return bits;
  endfunction

  function automatic int hot_set(int avoid = -1);
    /*verilator no_inline_task*/
    for (int tries = 0; tries < 32; tries++) begin
      int set;
      if (hot_starts.size() == 0) break;
      begin
        logic [PC_WIDTH-1:0] start = hot_starts[$urandom_range(hot_starts.size() - 1, 0)];
        set = int'(kh_ref_pkg::reference_btb_set(start, start));
      end
      if (set != avoid) return set;
    end
    return -1;
  endfunction

  // Write sprays against a hardware update

  typedef enum int {
    UPDATE_CORRECTED,
    UPDATE_RETIRE,
    UPDATE_UNCORRECTABLE,
    UPDATE_BIST_FAULT,
    UPDATE_CAUSE
  } update_e;

  update_e watched;
  int watched_way;
  bit watching;
  bit update_seen;
  bit update_in_access;
  longint unsigned update_cycle;
  logic [APB_ADDR_WIDTH-1:0] spray_address;
  logic [31:0] spray_data;

  // The probes only pick the cycle; expected values come from the register map
  function automatic bit update_now();
    /*verilator no_inline_task*/
    case (watched)
      UPDATE_CORRECTED: return tb.dut.u_safety.u_regs.safety_regs_status.corrected_increment != 0;
      UPDATE_RETIRE: return tb.dut.u_safety.u_regs.safety_regs_status.retire_set != 0;
      UPDATE_UNCORRECTABLE: return tb.dut.u_safety.u_regs.safety_regs_status.uncorrectable_record[watched_way] === 1'b1;
      UPDATE_BIST_FAULT: return tb.dut.u_safety.u_regs.safety_regs_status.bist_fault_record === 1'b1;
      default: return tb.dut.u_safety.cause_any === 1'b1;
    endcase
  endfunction

  // An update may last more than one cycle, so every cycle of the spray is compared
  always @(negedge clk) begin
    if (rst_n && watching && update_now()) begin
      if (!update_seen) update_cycle = cycle;
      update_seen = 1;
      if (tb.apb_ifu_psel && tb.apb_ifu_penable && tb.apb_ifu_pwrite && tb.apb_ifu_pstrb == 4'b1111
          && tb.apb_ifu_paddr == spray_address && tb.apb_ifu_pwdata == spray_data)
        update_in_access = 1;
    end
  end

  // Back-to-back writes, one access phase every other cycle, until the update is seen. A write
  // whose setup phase holds the update lands after it, so the last write decides the outcome.
  task automatic spray(string register, logic [31:0] data, update_e update, longint unsigned limit, output bit seen,
                       input int way = 0, input bit shift = 0);
    /*verilator no_inline_task*/
    longint unsigned start;
    spray_address = offset_of(register);
    spray_data = data;
    watched = update;
    watched_way = way;
    update_seen = 0;
    update_in_access = 0;
    @(posedge clk);
    if (shift) @(posedge clk);
    watching = 1;
    start = cycle;
    while (!update_seen && cycle - start < limit && error_count == 0 && rst_n)
      tb.apb.write_strobe(spray_address, data, 4'b1111, 1);
    watching = 0;
    seen = update_seen;
    if (seen)
      $display("progress: cycle %0d %s update %s the access phase of a %s write", update_cycle, update.name(),
               update_in_access ? "in" : "outside", register);
  endtask

  // Register race rules

  int unsigned race_hits[string];
  int unsigned race_misses[string];
  int unsigned unfound_upsets;

  function automatic void count_trial(string rule, bit in_access);
    /*verilator no_inline_task*/
    if (in_access) race_hits[rule]++;
    else race_misses[rule]++;
  endfunction

  function automatic bit decay_between(longint unsigned first, longint unsigned last);
    /*verilator no_inline_task*/
    longint unsigned since_first = first - reset_release_cycle;
    longint unsigned since_last = last - reset_release_cycle;
    return (since_first - 3) / WAY_DECAY_PERIOD != (since_last + 3) / WAY_DECAY_PERIOD;
  endfunction

  // Single-bit upset in a hot set, counted as corrected when a lookup reads it
  task automatic corrected_upset(output int set, output int way);
    /*verilator no_inline_task*/
    wait_cycles(3000);
    set = hot_set();
    way = $urandom_range(BTB_WAYS - 1, 0);
    if (set < 0) begin
      fail("no block written by P3 to place an upset in");
      return;
    end
    @(negedge clk);
    void'(flip_btb(set, way, $urandom_range(CODE_WIDTH - 1, 0)));
  endtask

  // ERROR_COUNT and WAY_COUNT: the written value plus the increment of its cycle
  task automatic counter_trial(bit way_counter, int trial);
    logic [31:0] written, value;
    int set, way;
    bit seen;
    string rule = way_counter ? "WAY_COUNT" : "ERROR_COUNT";
    restart_unit();
    wr("WAY_LIMIT", 0);
    written = way_counter ? 32'h0505_0505 : 32'h0000_0007;
    corrected_upset(set, way);
    if (set < 0) return;
    spray(rule, written, UPDATE_CORRECTED, FIND_LIMIT, seen, 0, trial % 2);
    if (!seen) begin
      unfound_upsets++;
      return;
    end
    wait_cycles(20);
    rd(rule, value);
    if (way_counter) begin
      logic [31:0] expected = written;
      if (decay_between(update_cycle, cycle)) begin
        $display("progress: WAY_COUNT trial not compared, because a decay fell between the update and the read");
        return;
      end
      if (update_in_access) expected[8*way+:8] = written[8*way+:8] + 1;
      expect_value($sformatf("WAY_COUNT after a write %s the cycle of a corrected error in way %0d",
                             update_in_access ? "in" : "next to", way), value, expected);
    end else begin
      expect_value($sformatf("ERROR_COUNT after a write %s the cycle of a corrected error",
                             update_in_access ? "in" : "next to"), value, update_in_access ? written + 1 : written);
    end
    count_trial(rule, update_in_access);
  endtask

  // RETIRE: the written mask OR the way that hardware retires in that cycle. BIST retires the way
  // for a stuck bit. A retirement by a lookup's error would come again as soon as a write brings the
  // way back, because a retired way's scrub writes the row back as read.
  task automatic retire_trial(int trial);
    logic [31:0] value;
    logic [3:0] written;
    int way, bit_index;
    bit seen;
    restart_unit();
    wr("WAY_LIMIT", 0);
    way = $urandom_range(BTB_WAYS - 1, 0);
    bit_index = CODE_WIDTH * way + 20;
    tb.dut.u_bpu.u_btb.g_bank[0].u_ram.stick_bit(7, bit_index, 1'b0);
    $display("progress: BTB bank 0 row 7 way %0d bit 20 stuck at 0", way);
    written = 4'(1 << ((way + 2) % BTB_WAYS));
    spray("RETIRE", 32'(written), UPDATE_RETIRE, 16 * FAST_INTERVAL, seen, 0, trial % 2);
    if (seen) begin
      wait_cycles(20);
      field("RETIRE", "MASK", value);
      expect_value($sformatf("RETIRE.MASK after writing %b %s the cycle that way %0d retires", written,
                             update_in_access ? "in" : "next to", way), value,
                   update_in_access ? 32'(written | 4'(1 << way)) : 32'(written));
      count_trial("RETIRE", update_in_access);
    end else begin
      fail($sformatf("BIST did not retire way %0d within 16 slots", way));
    end
    tb.dut.u_bpu.u_btb.g_bank[0].u_ram.release_bit(7, bit_index);
  endtask

  // UNCORRECTABLE: a record in the cycle of a clear wins, and the other way of the register clears
  task automatic uncorrectable_trial(int trial);
    logic [31:0] value, clear;
    int first_set, second_set, way, partner;
    string register;
    bit seen;
    restart_unit();
    wait_cycles(3000);
    way = (trial % 2) * 2;
    partner = way + 1;
    register = way < 2 ? "UNCORRECTABLE_0" : "UNCORRECTABLE_1";
    first_set = hot_set();
    if (first_set < 0) begin
      fail("no block written by P3 to place an upset in");
      return;
    end
    @(negedge clk);
    void'(flip_btb(first_set, partner, 24, 31));
    wait_field(register, $sformatf("WAY%0d_VALID", partner), 1, FIND_LIMIT, seen);
    if (!seen) begin
      unfound_upsets++;
      return;
    end
    second_set = hot_set(first_set);
    if (second_set < 0) begin
      fail("no second hot set for the uncorrectable record");
      return;
    end
    @(negedge clk);
    void'(flip_btb(second_set, way, 24, 31));
    clear = field_bits(register, $sformatf("WAY%0d_VALID", way)) | field_bits(register, $sformatf("WAY%0d_VALID", partner));
    spray(register, clear, UPDATE_UNCORRECTABLE, FIND_LIMIT, seen, way, trial % 4 >= 2);
    if (!seen) begin
      unfound_upsets++;
      return;
    end
    wait_cycles(20);
    rd(register, value);
    expect_value($sformatf("%s.WAY%0d_VALID after a clear %s the cycle of its record", register, way,
                           update_in_access ? "in" : "next to"),
                 get(value, register, $sformatf("WAY%0d_VALID", way)), update_in_access);
    expect_value($sformatf("%s.WAY%0d_SET after its record", register, way),
                 get(value, register, $sformatf("WAY%0d_SET", way)), second_set);
    expect_value($sformatf("%s.WAY%0d_VALID after a clear in the cycle of a record of way %0d", register, partner, way),
                 get(value, register, $sformatf("WAY%0d_VALID", partner)), 0);
    expect_value($sformatf("%s.WAY%0d_SET kept through the clear", register, partner),
                 get(value, register, $sformatf("WAY%0d_SET", partner)), first_set);
    count_trial("UNCORRECTABLE", update_in_access);
  endtask

  // BIST_FAULT and REENABLE against the hard fault that every pass in safe state finds again
  task automatic bist_fault_trials();
    logic [31:0] value;
    bit seen;
    int fault_trials = 0;
    int reenable_trials = 0;
    restart_unit();
    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.stick_bit(5, 1, 1'b0);
    $display("progress: bimodal bank 0 row 5 bit 1 stuck at 0");
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, 60 * FAST_INTERVAL, seen, 64);
    checks++;
    if (!seen) begin
      fail("no safe state after a stuck bit in the bimodal table");
      return;
    end
    for (int trial = 0; trial < 2 * RACE_TRIALS && error_count == 0; trial++) begin
      bit want_fault;
      if (race_hits["BIST_FAULT"] > 0 && race_hits["REENABLE"] > 0) break;
      want_fault = race_hits["BIST_FAULT"] == 0 && (trial % 2 == 0 || race_hits["REENABLE"] > 0);
      if (want_fault) begin
        spray("BIST_FAULT", field_bits("BIST_FAULT", "VALID"), UPDATE_BIST_FAULT, PASS_LIMIT, seen, 0, fault_trials % 2);
        fault_trials++;
        if (!seen) begin
          fail("no BIST hard fault recorded within a pass in safe state");
          return;
        end
        wait_cycles(20);
        rd("BIST_FAULT", value);
        expect_value($sformatf("BIST_FAULT.VALID after a clear %s the cycle of a record", update_in_access ? "in" : "next to"),
                     get(value, "BIST_FAULT", "VALID"), update_in_access);
        expect_value("BIST_FAULT.ARRAY", get(value, "BIST_FAULT", "ARRAY"), SOURCE_BIMODAL);
        expect_value("BIST_FAULT.ROW", get(value, "BIST_FAULT", "ROW"), 5);
        expect_value("BIST_FAULT.BIT", get(value, "BIST_FAULT", "BIT"), 1);
        count_trial("BIST_FAULT", update_in_access);
      end else begin
        spray("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"), UPDATE_CAUSE, PASS_LIMIT, seen, 0,
              reenable_trials % 2);
        reenable_trials++;
        if (!seen) begin
          fail("no safe-state cause within a pass in safe state");
          return;
        end
        wait_cycles(20);
        rd("SAFE_STATUS", value);
        expect_value($sformatf("SAFE_STATUS.REENABLE after a REENABLE write %s the cycle of a hard fault",
                               update_in_access ? "in" : "next to"),
                     get(value, "SAFE_STATUS", "REENABLE"), !update_in_access);
        expect_value("SAFE_STATUS.SAFE_STATE with the bit stuck", get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
        count_trial("REENABLE", update_in_access);
      end
    end
    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.release_bit(5, 1);
  endtask

  task automatic race_rules_test();
    string rules[$] = '{"ERROR_COUNT", "WAY_COUNT", "RETIRE", "UNCORRECTABLE"};
    foreach (rules[i]) begin
      race_hits[rules[i]] = 0;
      race_misses[rules[i]] = 0;
    end
    race_hits["BIST_FAULT"] = 0;
    race_hits["REENABLE"] = 0;
    race_misses["BIST_FAULT"] = 0;
    race_misses["REENABLE"] = 0;
    foreach (rules[i]) begin
      for (int trial = 0; trial < RACE_TRIALS && race_hits[rules[i]] == 0 && error_count == 0; trial++) begin
        $display("progress: %s rule, trial %0d", rules[i], trial);
        case (rules[i])
          "ERROR_COUNT": counter_trial(0, trial);
          "WAY_COUNT": counter_trial(1, trial);
          "RETIRE": retire_trial(trial);
          default: uncorrectable_trial(trial);
        endcase
      end
    end
    bist_fault_trials();
  endtask

  // S1 and S4: causes placed around the exit cycle

  int unsigned exit_trials;
  int unsigned reentries;
  int unsigned stalled_reentries;
  longint unsigned worst_reentry;

  // Safe state by the pin, a clean pass and REENABLE latched, so that the pin's fall decides the exit
  task automatic hold_by_pin(output bit ready);
    /*verilator no_inline_task*/
    bit seen;
    ready = 0;
    tb.safety.set_pin(1);
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, 200, seen);
    checks++;
    if (!seen) begin
      fail("no safe state with the pin high");
      return;
    end
    wait_field("SAFE_STATUS", "CLEAN_PASS", 1, CLEAN_PASS_LIMIT, seen, 64);
    checks++;
    if (!seen) begin
      fail($sformatf("no clean pass in safe state within %0d cycles", CLEAN_PASS_LIMIT));
      return;
    end
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_cycles(20);
    ready = 1;
  endtask

  // Edges from the one before the pin's fall to the first with ifu_sm_safe_state low
  task automatic calibrate_pin_exit(output int latency);
    bit ready;
    latency = -1;
    hold_by_pin(ready);
    if (!ready) return;
    @(posedge clk);
    #0.6;
    tb.safety.safe_request_async = 1'b0;
    for (int edges = 1; edges < 50; edges++) begin
      @(posedge clk);
      #0.1;
      if (tb.ifu_sm_safe_state === 1'b0) begin
        latency = edges;
        break;
      end
    end
    $display("progress: safe state low from edge %0d after the pin's fall", latency);
    checks++;
    if (latency < 3) fail("the exit after the pin's fall was not measured");
    wait_cycles(20);
  endtask

  // Wait for the re-entry's first safe-state iTLB request and check its latency from the cause
  task automatic measure_reentry(string label, longint unsigned cause_cycle);
    /*verilator no_inline_task*/
    longint unsigned start = cycle;
    while (!(last_safe && request_after_rise && safe_rise_cycle >= cause_cycle) && cycle - start < 2000) @(posedge clk);
    checks++;
    if (!(last_safe && request_after_rise && safe_rise_cycle >= cause_cycle)) begin
      fail($sformatf("%s: no safe-state iTLB request within 2000 cycles of the re-entry", label));
      return;
    end
    $display("progress: %s: safe state again in cycle %0d, first safe-state iTLB request %0d cycles after the cause",
             label, safe_rise_cycle, first_request_cycle - cause_cycle);
    if (first_request_cycle - cause_cycle > worst_reentry) worst_reentry = first_request_cycle - cause_cycle;
    if (first_request_cycle - cause_cycle > ENTRY_LIMIT)
      fail($sformatf("%s: re-entry took %0d cycles to the first iTLB request, the limit is %0d", label,
                     first_request_cycle - cause_cycle, ENTRY_LIMIT));
  endtask

  // REQUEST with its access phase at an offset from the exit cycle that the pin's fall decides;
  // stalled holds commit for the last 400 cycles in safe state, so that the FTQ is full
  task automatic request_exit_trial(int latency, int offset, bit stalled);
    logic [31:0] earlier, after, status;
    int unsigned falls_before;
    int unsigned saved_commit = commit_latency;
    string label = $sformatf("REQUEST %0d cycles from the exit%s", offset, stalled ? ", commit stalled" : "");
    bit ready;
    hold_by_pin(ready);
    if (!ready) return;
    rd("SAFE_STATUS", earlier);
    if (stalled) begin
      commit_latency = 100_000;
      wait_cycles(400);
    end
    falls_before = safe_falls;
    @(posedge clk);
    fork
      begin
        #0.6;
        tb.safety.safe_request_async = 1'b0;
      end
      begin
        repeat (latency - 2 + offset) @(posedge clk);
        tb.apb.write_strobe(offset_of("SAFE_CONTROL"), field_bits("SAFE_CONTROL", "REQUEST"), 4'b1111, 1);
      end
    join
    #0.1;
    exit_trials++;
    if (offset <= 0) begin
      wait_cycles(40);
      checks++;
      if (safe_falls != falls_before) fail($sformatf("%s: the unit left safe state", label));
      rd("SAFE_STATUS", after);
      expect_value({label, ": SAFE_STATE"}, get(after, "SAFE_STATUS", "SAFE_STATE"), 1);
      expect_value({label, ": REENABLE cleared by the cause"}, get(after, "SAFE_STATUS", "REENABLE"), 0);
      expect_value({label, ": ENTRIES"}, get(after, "SAFE_STATUS", "ENTRIES"), get(earlier, "SAFE_STATUS", "ENTRIES"));
    end else begin
      measure_reentry(label, request_access_cycle);
      checks++;
      if (safe_falls != falls_before + 1) fail($sformatf("%s: %0d exits seen, expected one", label, safe_falls - falls_before));
      else if (longint'(request_access_cycle) != longint'(safe_fall_cycle) + offset - 1)
        fail($sformatf("%s: the request's access phase fell in cycle %0d, %0d cycles after the exit in cycle %0d",
                       label, request_access_cycle, request_access_cycle - safe_fall_cycle + 1, safe_fall_cycle - 1));
      if (stalled) begin
        stalled_reentries++;
        checks++;
        if (ftq_full_cycle + 20 < safe_rise_cycle)
          fail($sformatf("%s: the FTQ was not full within 20 cycles before the re-entry", label));
      end
      reentries++;
      rd("SAFE_STATUS", after);
      expect_value({label, ": SAFE_STATE"}, get(after, "SAFE_STATUS", "SAFE_STATE"), 1);
      expect_value({label, ": SOURCE"}, get(after, "SAFE_STATUS", "SOURCE"), SOURCE_REQUEST);
      expect_value({label, ": ENTRIES"}, get(after, "SAFE_STATUS", "ENTRIES"), get(earlier, "SAFE_STATUS", "ENTRIES") + 1);
    end
    field("ERROR_STATUS_1", "REQUEST", status);
    expect_value({label, ": REQUEST fatal status"}, status & 4'b1000, 4'b1000);
    if (stalled) begin
      commit_latency = saved_commit;
      foreach (tb.backend.commit_queue[i]) tb.backend.commit_queue[i].due = tb.backend.cycle + commit_latency;
      wait_cycles(2000);
    end
  endtask

  task automatic exit_request_test();
    int latency;
    restart_unit();
    wait_cycles(2000);
    calibrate_pin_exit(latency);
    if (latency < 3) return;
    for (int offset = -1; offset <= 1 && error_count == 0; offset++) request_exit_trial(latency, offset, 0);
    for (int offset = 1; offset <= 3 && error_count == 0; offset++) request_exit_trial(latency, offset, 1);
    tb.safety.set_pin(0);
  endtask

  // Safe state by REQUEST with a clean pass, the pin low, and REENABLE not yet written
  task automatic hold_for_reenable(output bit ready);
    /*verilator no_inline_task*/
    logic [31:0] value;
    bit seen;
    ready = 0;
    field("SAFE_STATUS", "SAFE_STATE", value);
    if (value == 0) wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REQUEST"));
    wait_field("SAFE_STATUS", "SAFE_STATE", 1, 200, seen);
    checks++;
    if (!seen) begin
      fail("no safe state after REQUEST");
      return;
    end
    wait_field("SAFE_STATUS", "CLEAN_PASS", 1, CLEAN_PASS_LIMIT, seen, 64);
    checks++;
    if (!seen) begin
      fail($sformatf("no clean pass in safe state within %0d cycles", CLEAN_PASS_LIMIT));
      return;
    end
    wait_cycles(20);
    ready = 1;
  endtask

  // Edges from the REENABLE write's start to the first with ifu_sm_safe_state low
  task automatic calibrate_reenable_exit(output int latency);
    /*verilator no_inline_task*/
    bit ready;
    latency = -1;
    hold_for_reenable(ready);
    if (!ready) return;
    @(posedge clk);
    tb.apb.write_strobe(offset_of("SAFE_CONTROL"), field_bits("SAFE_CONTROL", "REENABLE"), 4'b1111, 1);
    #0.1;
    for (int edges = 2; edges < 50; edges++) begin
      if (tb.ifu_sm_safe_state === 1'b0) begin
        latency = edges;
        break;
      end
      @(posedge clk);
      #0.1;
    end
    $display("progress: safe state low from edge %0d after the REENABLE write started", latency);
    checks++;
    if (latency < 3) fail("the exit after REENABLE was not measured");
  endtask

  // A pin rise whose synchronized level reaches the controller at an offset from the exit cycle
  // that REENABLE decides. The two synchronizer flops pass a rise between edges j and j+1 in the
  // cycle after edge j+2, and the probe confirms the cycle.
  task automatic pin_exit_trial(int latency, int offset);
    /*verilator no_inline_task*/
    logic [31:0] earlier, after, status;
    int unsigned falls_before;
    longint unsigned start_cycle;
    int rise_edge = latency - 3 + offset;
    string label = $sformatf("pin rise %0d cycles from the exit", offset);
    bit ready;
    hold_for_reenable(ready);
    if (!ready) return;
    rd("SAFE_STATUS", earlier);
    falls_before = safe_falls;
    @(posedge clk);
    @(posedge clk);
    #0.1;
    start_cycle = cycle;
    fork
      begin
        repeat (2 + rise_edge) @(posedge clk);
        #0.5;
        tb.safety.pin_driven = 1;
        tb.safety.safe_request_async = 1'b1;
      end
      begin
        @(posedge clk);
        @(posedge clk);
        tb.apb.write_strobe(offset_of("SAFE_CONTROL"), field_bits("SAFE_CONTROL", "REENABLE"), 4'b1111, 1);
      end
    join
    wait_cycles(40);
    exit_trials++;
    // The exit cycle counts from the edge that starts the REENABLE write, two cycles after start_cycle
    checks++;
    if (longint'(sync_pin_rise_cycle) != longint'(start_cycle) + 2 + latency - 1 + offset)
      fail($sformatf("%s: the synchronized pin rose in cycle %0d, the exit cycle is %0d", label, sync_pin_rise_cycle,
                     start_cycle + 2 + latency - 1));
    rd("SAFE_STATUS", after);
    if (offset <= 0) begin
      checks++;
      if (safe_falls != falls_before) fail($sformatf("%s: the unit left safe state", label));
      expect_value({label, ": SAFE_STATE"}, get(after, "SAFE_STATUS", "SAFE_STATE"), 1);
      expect_value({label, ": REENABLE cleared by the cause"}, get(after, "SAFE_STATUS", "REENABLE"), 0);
      expect_value({label, ": ENTRIES"}, get(after, "SAFE_STATUS", "ENTRIES"), get(earlier, "SAFE_STATUS", "ENTRIES"));
    end else begin
      checks++;
      if (safe_falls != falls_before + 1) fail($sformatf("%s: %0d exits seen, expected one", label, safe_falls - falls_before));
      reentries++;
      expect_value({label, ": SAFE_STATE"}, get(after, "SAFE_STATUS", "SAFE_STATE"), 1);
      expect_value({label, ": SOURCE"}, get(after, "SAFE_STATUS", "SOURCE"), SOURCE_PIN);
      expect_value({label, ": ENTRIES"}, get(after, "SAFE_STATUS", "ENTRIES"), get(earlier, "SAFE_STATUS", "ENTRIES") + 1);
    end
    field("ERROR_STATUS_1", "PIN", status);
    expect_value({label, ": PIN fatal status"}, status & 4'b1000, 4'b1000);
    tb.safety.set_pin(0);
    wait_cycles(20);
  endtask

  task automatic exit_pin_test();
    int latency;
    restart_unit();
    wait_cycles(2000);
    calibrate_reenable_exit(latency);
    if (latency < 3) return;
    for (int offset = -1; offset <= 1 && error_count == 0; offset++) pin_exit_trial(latency, offset);
    tb.safety.release_pin();
  endtask

  // A BIST hard fault in the exit cycle. In safe state the passes run back to back with no other user
  // of the arrays, so the fault comes a fixed number of cycles after the start of the pass that finds
  // it. That distance is measured twice, and the pin's fall is then placed so that the exit cycle it
  // decides meets the fault.

  bit last_pass_start;
  longint unsigned pass_start_cycle;
  bit last_cause;
  longint unsigned cause_cycle;
  int unsigned cause_rises;

  always @(negedge clk) begin
    if (rst_n) begin
      bit start, cause;
      start = tb.dut.u_safety.u_bist.bist_safety_pass_start === 1'b1;
      cause = tb.dut.u_safety.cause_any === 1'b1;
      if (start && !last_pass_start) pass_start_cycle = cycle;
      if (cause && !last_cause) begin
        cause_cycle = cycle;
        cause_rises++;
      end
      last_pass_start = start;
      last_cause = cause;
    end
  end

  task automatic stick_bimodal(bit stuck);
    /*verilator no_inline_task*/
    if (stuck) tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.stick_bit(5, 1, 1'b0);
    else tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.release_bit(5, 1);
  endtask

  // Start of the next pass, then the stuck bit until its hard fault; returns the distance
  task automatic fault_distance(output longint distance);
    /*verilator no_inline_task*/
    longint unsigned start, rises;
    distance = -1;
    start = cycle;
    while (pass_start_cycle <= start && cycle - start < 2 * PASS_LIMIT && error_count == 0) @(posedge clk);
    if (pass_start_cycle <= start) begin
      fail("no BIST pass started in safe state");
      return;
    end
    stick_bimodal(1);
    rises = cause_rises;
    start = cycle;
    while (cause_rises == rises && cycle - start < PASS_LIMIT && error_count == 0) @(posedge clk);
    stick_bimodal(0);
    if (cause_rises == rises) begin
      fail("no hard fault in the pass with the stuck bit");
      return;
    end
    distance = longint'(cause_cycle) - longint'(pass_start_cycle);
    $display("progress: pass started in cycle %0d, hard fault in cycle %0d, %0d cycles later", pass_start_cycle,
             cause_cycle, distance);
  endtask

  // Clean pass with the pin high, then REENABLE, so that the pin's fall decides the exit
  task automatic clean_and_reenable(output bit ready);
    /*verilator no_inline_task*/
    bit seen;
    longint unsigned start = cycle;
    ready = 0;
    // Wait for a pass that started after the fault to end
    while (pass_start_cycle <= start && cycle - start < 2 * PASS_LIMIT && error_count == 0) @(posedge clk);
    wait_field("SAFE_STATUS", "CLEAN_PASS", 1, CLEAN_PASS_LIMIT, seen, 64);
    checks++;
    if (!seen) begin
      fail($sformatf("no clean pass in safe state within %0d cycles", CLEAN_PASS_LIMIT));
      return;
    end
    wr("SAFE_CONTROL", field_bits("SAFE_CONTROL", "REENABLE"));
    wait_cycles(20);
    ready = 1;
  endtask

  task automatic fault_exit_trial(int latency, longint distance, int offset);
    /*verilator no_inline_task*/
    logic [31:0] value, status;
    longint unsigned start, rises;
    longint fall_edge;
    int unsigned falls_before;
    string label = $sformatf("hard fault %0d cycles from the exit", offset);
    bit ready;
    clean_and_reenable(ready);
    if (!ready) return;
    falls_before = safe_falls;
    start = cycle;
    while (pass_start_cycle <= start && cycle - start < 2 * PASS_LIMIT && error_count == 0) @(posedge clk);
    if (pass_start_cycle <= start) begin
      fail("no BIST pass started in safe state");
      return;
    end
    stick_bimodal(1);
    rises = cause_rises;
    // The exit cycle is latency - 1 cycles after the cycle in which the pin falls
    fall_edge = longint'(pass_start_cycle) + distance - offset - latency + 1;
    while (longint'(cycle) < fall_edge && error_count == 0) @(negedge clk);
    tb.safety.safe_request_async = 1'b0;
    while (cause_rises == rises && cycle - start < 2 * PASS_LIMIT && error_count == 0) @(posedge clk);
    stick_bimodal(0);
    wait_cycles(40);
    exit_trials++;
    checks++;
    if (longint'(cause_cycle) != fall_edge + latency - 1 + offset)
      fail($sformatf("%s: the hard fault came in cycle %0d, the exit cycle is %0d", label, cause_cycle,
                     fall_edge + latency - 1));
    if (safe_falls != falls_before) fail($sformatf("%s: the unit left safe state", label));
    rd("SAFE_STATUS", value);
    expect_value({label, ": SAFE_STATE"}, get(value, "SAFE_STATUS", "SAFE_STATE"), 1);
    expect_value({label, ": REENABLE cleared by the fault"}, get(value, "SAFE_STATUS", "REENABLE"), 0);
    field("ERROR_STATUS_0", "BIMODAL", status);
    expect_value({label, ": BIMODAL fatal status"}, status & 4'b1000, 4'b1000);
    tb.safety.set_pin(1);
    wait_cycles(20);
  endtask

  task automatic exit_fault_test();
    int latency;
    longint first, second;
    bit ready;
    restart_unit();
    wait_cycles(2000);
    calibrate_pin_exit(latency);
    if (latency < 3) return;
    hold_by_pin(ready);
    if (!ready) return;
    fault_distance(first);
    fault_distance(second);
    checks++;
    if (first < 0 || first != second) begin
      fail($sformatf("the hard fault came %0d and %0d cycles after the pass start, so it cannot be placed", first, second));
      return;
    end
    for (int offset = -1; offset <= 0 && error_count == 0; offset++) fault_exit_trial(latency, first, offset);
    tb.safety.set_pin(0);
    wait_cycles(20);
    tb.safety.release_pin();
  endtask

  // Hold of P0 by the safety controller

  int unsigned hold_cycles;
  int unsigned hold_launches;
  int unsigned forced_requests;
  int unsigned forced_unheld;
  int unsigned scrub_holds;
  int unsigned queue_holds;
  bit btb_upset_pending;
  bit bimodal_phase;

  // In every cycle: no lookup while the hold is high, and no forced request to a prediction array
  // unless P0 holds or prediction is off
  always @(negedge clk) begin
    if (rst_n && active_test == "bpu_hold_p0") begin
      bit hold;
      hold = tb.dut.u_safety.safety_bpu_hold_p0 === 1'b1;
      if (hold) hold_cycles++;
      if (hold && bimodal_phase) queue_holds++;
      if (hold && tb.dut.u_bpu.lookup_valid_p0 === 1'b1) begin
        hold_launches++;
        fail($sformatf("cycle %0d: P0 launched a lookup while safety_bpu_hold_p0 was high", cycle));
      end
      for (int array = 0; array < kh_safety_pkg::BPU_ARRAYS; array++) begin
        if (tb.dut.u_safety.safety_array_maint[array].request_valid === 1'b1
            && tb.dut.u_safety.safety_array_maint[array].request.forced === 1'b1) begin
          forced_requests++;
          if (!hold && tb.dut.u_safety.safety_bpu_enable === 1'b1) begin
            forced_unheld++;
            fail($sformatf("cycle %0d: forced request to array %0d with prediction on and P0 not held", cycle, array));
          end
        end
      end
    end
  end

  // BTB upset in a hot set: from the cycle after its P2 cancel until its scrub writes the row, P0
  // holds and launches nothing, and P0 launches again soon after the scrub
  task automatic scrub_hold_episode(int episode);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::word_t corrupted;
    int set, way;
    bit cancelled = 0;
    bit repaired = 0;
    longint unsigned start, cancel_cycle, repair_cycle;
    wait_cycles(500);
    set = hot_set();
    if (set < 0) begin
      fail("no block written by P3 to place an upset in");
      return;
    end
    way = $urandom_range(BTB_WAYS - 1, 0);
    @(negedge clk);
    btb_upset_pending = 1;
    if (episode % 2 == 0) corrupted = flip_btb(set, way, $urandom_range(CODE_WIDTH - 1, 0));
    else corrupted = flip_btb(set, way, 24, 31);
    start = cycle;
    while (!repaired && cycle - start < FIND_LIMIT && error_count == 0) begin
      @(negedge clk);
      if (btb_row(set) != corrupted) begin
        repaired = 1;
        repair_cycle = cycle;
      end else if (cancelled && cycle > cancel_cycle) begin
        checks++;
        if (tb.dut.u_safety.safety_bpu_hold_p0 !== 1'b1)
          fail($sformatf("cycle %0d: safety_bpu_hold_p0 low after the cancel in cycle %0d and before the scrub of BTB set %0d",
                         cycle, cancel_cycle, set));
      end
      if (!cancelled && tb.dut.u_bpu.cancel_p2 === 1'b1) begin
        cancelled = 1;
        cancel_cycle = cycle;
      end
    end
    if (!repaired) begin
      unfound_upsets++;
      $display("progress: upset in BTB set %0d way %0d not scrubbed within %0d cycles, taken back", set, way, FIND_LIMIT);
      @(negedge clk);
      if (btb_row(set) == corrupted) void'(flip_btb(set, way, 24, 31));
      btb_upset_pending = 0;
      return;
    end
    if (cancelled) scrub_holds++;
    $display("progress: BTB set %0d way %0d %s in cycle %0d, scrubbed in cycle %0d", set, way,
             cancelled ? "cancelled" : "reported without a cancel", cancelled ? cancel_cycle : 0, repair_cycle);

    // P0 launches again once the scrub has answered
    start = cycle;
    while (tb.dut.u_bpu.lookup_valid_p0 !== 1'b1 && cycle - start < 200) @(negedge clk);
    checks++;
    if (tb.dut.u_bpu.lookup_valid_p0 !== 1'b1) fail($sformatf("no lookup within 200 cycles of the scrub of BTB set %0d", set));
    btb_upset_pending = 0;
  endtask

  task automatic hold_test();
    logic [31:0] value;
    kh_ram_registry_pkg::ram_handle banks[2];
    longint unsigned start;
    restart_unit();
    wr("WAY_LIMIT", 0);
    wait_cycles(3000);
    for (int episode = 0; episode < 12 && error_count == 0; episode++) scrub_hold_episode(episode);

    // Parity upsets in every bimodal row fill the bimodal scrub queue
    banks[0] = kh_ram_registry_pkg::lookup("tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram");
    banks[1] = kh_ram_registry_pkg::lookup("tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram");
    if (banks[0] == null || banks[1] == null) begin
      fail("bimodal banks not in the RAM registry");
      return;
    end
    @(negedge clk);
    foreach (banks[bank])
      for (int row = 0; row < banks[bank].depth; row++) begin
        kh_ram_registry_pkg::word_t bits = banks[bank].peek(row);
        bits[0] ^= 1'b1;
        banks[bank].poke(row, bits);
      end
    $display("progress: cycle %0d one bit flipped in every bimodal row", cycle);
    bimodal_phase = 1;
    wait_cycles(5000);
    bimodal_phase = 0;
    field("ERROR_COUNT", "DETECTED", value);
    $display("progress: %0d detected errors counted in 5000 cycles, %0d hold cycles", value, queue_holds);
    checks++;
    if (value == 0) fail("no parity upset in the bimodal table was counted");

    // The unit runs on
    start = cycle;
    while (tb.dut.u_bpu.lookup_valid_p0 !== 1'b1 && cycle - start < 200) @(negedge clk);
    checks++;
    if (tb.dut.u_bpu.lookup_valid_p0 !== 1'b1) fail("no lookup 5000 cycles after the bimodal upsets");
    field("SAFE_STATUS", "SAFE_STATE", value);
    expect_value("SAFE_STATUS.SAFE_STATE after the upsets", value, 0);
  endtask

  // Long run of WAY_COUNT decay (S3)

  longint unsigned decay_cycles = DECAY_CYCLES;
  logic [PC_WIDTH-1:0] pass_trace[$];
  int unsigned decay_passes;
  int unsigned decay_upsets;
  int unsigned decay_btb_upsets;
  int unsigned decay_btb_cleared;
  int unsigned decay_taken_back;
  int unsigned way_count_max;
  int unsigned decay_corrected;
  int unsigned decay_detected;
  logic [3:0] decay_retired;
  int unsigned decay_samples;
  longint unsigned decay_run_cycles;
  kh_ram_registry_pkg::word_t last_flip;

  function automatic void decay_program();
    /*verilator no_inline_task*/
    void'($value$plusargs("decay_cycles=%d", decay_cycles));
    tb.kernel_program();
    pass_trace = trace;
    decay_passes = 1;
    // The cycle limit of the run is taken from the trace length at the start
    while (longint'(trace.size()) * 200 < decay_cycles + 100_000) add_decay_pass();
  endfunction

  function automatic void add_decay_pass();
    /*verilator no_inline_task*/
    flush_after[trace.size() - 1] = 1;
    foreach (pass_trace[i]) trace.push_back(pass_trace[i]);
    decay_passes++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && active_test == "way_decay" && busy && tb.backend.position + 3000 >= trace.size()) add_decay_pass();
  end

  // Other prediction arrays, by registry path
  function automatic string other_array(int pick);
    /*verilator no_inline_task*/
    case (pick % 4)
      0: return $sformatf("tb.dut.u_bpu.u_tage.g_bimodal_bank[%0d].u_ram", $urandom_range(1, 0));
      1: return $sformatf("tb.dut.u_bpu.u_tage.g_table[%0d].g_bank[%0d].u_ram", $urandom_range(3, 0), $urandom_range(1, 0));
      2: return $sformatf("tb.dut.u_bpu.u_itc.g_bank[%0d].u_ram", $urandom_range(1, 0));
      default: return $sformatf("tb.dut.u_bpu.u_tage.g_table[%0d].g_bank[%0d].u_ram", $urandom_range(3, 0), $urandom_range(1, 0));
    endcase
  endfunction

  task automatic read_decay_figures();
    /*verilator no_inline_task*/
    logic [31:0] value;
    rd("WAY_COUNT", value);
    for (int way = 0; way < BTB_WAYS; way++) if (value[8*way+:8] > way_count_max) way_count_max = value[8*way+:8];
    rd("ERROR_COUNT", value);
    decay_corrected = value[15:0];
    decay_detected = value[31:16];
    rd("RETIRE", value);
    decay_retired = value[3:0];
    decay_samples++;
  endtask

  // One upset every 10,000 cycles over the prediction arrays, three of four in a BTB way at a set
  // that lookups read, so that each way counts a corrected error about every 53,000 cycles
  task automatic decay_test();
    /*verilator no_inline_task*/
    logic [31:0] value;
    int last_set = -1;
    kh_ram_registry_pkg::word_t last_corrupted;
    longint unsigned start, next_sample;
    wait_cycles(2000);
    field("STATUS", "INIT_DONE", value);
    expect_value("STATUS.INIT_DONE before the run", value, 1);
    field("WAY_LIMIT", "LIMIT", value);
    expect_value("WAY_LIMIT at its reset value", value, WAY_LIMIT_RESET);
    start = cycle;
    next_sample = cycle + WAY_DECAY_PERIOD / 2;
    $display("progress: decay run of %0d cycles, one upset every %0d cycles", decay_cycles, DECAY_SPACING);
    while (cycle - start < decay_cycles && error_count == 0) begin
      wait_cycles(DECAY_SPACING);
      @(negedge clk);
      // An upset that no lookup found is taken back, so that a second upset never makes a double error
      if (last_set >= 0) begin
        if (btb_row(last_set) == last_corrupted) begin
          kh_ram_registry_pkg::ram_handle ram;
          ram = btb_bank(last_set % BTB_BANKS);
          ram.poke(last_set / BTB_BANKS, last_corrupted ^ last_flip);
          decay_taken_back++;
        end else decay_btb_cleared++;
        last_set = -1;
      end
      if (decay_upsets % 4 != 3) begin
        int set = hot_set();
        int way = $urandom_range(BTB_WAYS - 1, 0);
        int bit_index = $urandom_range(CODE_WIDTH - 1, 0);
        if (set >= 0) begin
          kh_ram_registry_pkg::ram_handle ram;
          kh_ram_registry_pkg::word_t bits;
          ram = btb_bank(set % BTB_BANKS);
          bits = ram.peek(set / BTB_BANKS);
          last_flip = '0;
          last_flip[CODE_WIDTH*way+bit_index] = 1'b1;
          last_corrupted = bits ^ last_flip;
          ram.poke(set / BTB_BANKS, last_corrupted);
          last_set = set;
          decay_btb_upsets++;
        end
      end else begin
        kh_ram_registry_pkg::ram_handle ram;
        kh_ram_registry_pkg::word_t bits;
        ram = kh_ram_registry_pkg::lookup(other_array(decay_upsets / 4));
        if (ram == null) fail("a prediction array is missing from the RAM registry");
        else begin
          int row = $urandom_range(ram.depth - 1, 0);
          bits = ram.peek(row);
          bits[$urandom_range(ram.width - 1, 0)] ^= 1'b1;
          ram.poke(row, bits);
        end
      end
      decay_upsets++;
      if (cycle >= next_sample) begin
        read_decay_figures();
        next_sample += WAY_DECAY_PERIOD;
        if (decay_samples % 16 == 0)
          $display("progress: cycle %0d, %0d upsets, CORRECTED %0d, highest WAY_COUNT field so far %0d, RETIRE %b",
                   cycle - start, decay_upsets, decay_corrected, way_count_max, decay_retired);
      end
    end
    decay_run_cycles = cycle - start;
    read_decay_figures();
    rd("WAY_COUNT", value);
    $display("way decay: %0d cycles, %0d upsets (%0d in BTB ways, %0d of them cleared by a scrub or a write, %0d taken back), CORRECTED %0d, DETECTED %0d, highest WAY_COUNT field %0d of limit %0d, final WAY_COUNT %h, ways retired %b",
             decay_run_cycles, decay_upsets, decay_btb_upsets, decay_btb_cleared, decay_taken_back, decay_corrected,
             decay_detected, way_count_max, WAY_LIMIT_RESET, value, decay_retired);
    expect_value("RETIRE.MASK after the run", decay_retired, 0);
    field("SAFE_STATUS", "ENTRIES", value);
    expect_value("SAFE_STATUS.ENTRIES after the run", value, 0);
    checks++;
    if (tb.safety.count_events(1, RETIRED, 0) != 0) fail("a BTB retired event reached the safety manager");
    if (decay_run_cycles < decay_cycles) fail($sformatf("the run stopped after %0d of %0d cycles", decay_run_cycles, decay_cycles));
    if (decay_corrected == 0) fail("no corrected error was counted");
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    case (name)
      "safe_exit_request": exit_request_test();
      "safe_exit_pin": exit_pin_test();
      "safe_exit_bist_fault": exit_fault_test();
      "reg_race_rules": race_rules_test();
      "bpu_hold_p0": hold_test();
      "way_decay": decay_test();
      default: ;
    endcase
    tb.backend.done = 1;
    finished = 1;
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(finished, "the review sequence ran to its end");
    require(checks > 0, "review results were compared");
    case (name)
      "safe_exit_request": begin
        require(exit_trials == 6, "six exit trials");
        require(reentries == 4, "four re-entries right after an exit");
        require(stalled_reentries == 3, "three re-entries with commit stalled");
      end
      "safe_exit_pin": begin
        require(exit_trials == 3, "three exit trials");
        require(reentries == 1, "one re-entry right after an exit");
      end
      "safe_exit_bist_fault": require(exit_trials == 2, "two exit trials");
      "reg_race_rules": begin
        string rules[$] = '{"ERROR_COUNT", "WAY_COUNT", "RETIRE", "UNCORRECTABLE", "BIST_FAULT", "REENABLE"};
        foreach (rules[i])
          require(race_hits.exists(rules[i]) && race_hits[rules[i]] > 0,
                  $sformatf("a %s write in the cycle of its hardware update", rules[i]));
      end
      "bpu_hold_p0": begin
        require(scrub_holds >= 6, "six BTB upsets cancelled and held until their scrub");
        require(hold_cycles > 0, "cycles with safety_bpu_hold_p0 high");
        require(queue_holds > 0, "hold cycles from the bimodal scrub queue");
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    $display("review: %0d values compared, %0d exit trials, %0d re-entries (%0d with commit stalled), longest re-entry %0d cycles (limit %0d)",
             checks, exit_trials, reentries, stalled_reentries, worst_reentry, ENTRY_LIMIT);
    foreach (race_hits[rule])
      $display("race rule %s: %0d writes in the update cycle, %0d next to it", rule, race_hits[rule], race_misses[rule]);
    if (active_test == "bpu_hold_p0")
      $display("hold of P0: %0d hold cycles, %0d of them after the bimodal upsets, %0d BTB upsets held until their scrub, %0d forced requests to prediction arrays, %0d of them unheld, %0d launches while held",
               hold_cycles, queue_holds, scrub_holds, forced_requests, forced_unheld, hold_launches);
    if (unfound_upsets > 0) $display("review: %0d upsets not found by a lookup in time", unfound_upsets);
  endfunction

endmodule
