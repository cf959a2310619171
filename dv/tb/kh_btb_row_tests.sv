// BTB set contents under BIST traffic

module kh_btb_row_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] ROW_BASE = 40'h00_8000_0000;
  localparam int unsigned CODE_BYTES = 6144;
  localparam int unsigned TRANSFER_PERCENT = 20;
  localparam int unsigned COMPRESSED_PERCENT = 35;
  localparam int unsigned TRACE_LENGTH = 400_000;
  localparam int unsigned FAST_INTERVAL = 1024;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned BIST_CYCLES = 9000;
  localparam int unsigned QUIET_CYCLES = 3000;
  localparam int unsigned INIT_LIMIT = 3000;
  localparam int unsigned OFFLINE_LIMIT = 4000;
  localparam int unsigned SHOWN_FAULTS = 12;
  localparam int unsigned DRAW_ATTEMPTS = 1000;

  // Branch behaviour on the committed path
  typedef enum int {
    BEHAVIOUR_LOOP,
    BEHAVIOUR_ALWAYS,
    BEHAVIOUR_NEVER,
    BEHAVIOUR_RANDOM
  } behaviour_e;

  typedef enum int {
    ROLE_LOOP,
    ROLE_FORWARD,
    ROLE_JUMP,
    ROLE_CALL,
    ROLE_CALL_INDIRECT,
    ROLE_RETURN,
    ROLE_INDIRECT
  } role_e;

  // Transfer of the program, as laid out
  typedef struct {
    int          length;
    cfi_kind_e   kind;
    behaviour_e  behaviour;
    int          trips;
    logic [PC_WIDTH-1:0] target;
    bit          direct;
  } transfer_t;

  string active_test;
  bit busy;

  // Program
  transfer_t transfers[logic [PC_WIDTH-1:0]];
  logic [PC_WIDTH-1:0] pending_forward[$];
  logic [PC_WIDTH-1:0] set_windows[BTB_SETS][$];
  int unsigned kind_count[8];
  int unsigned compressed_count;

  // Results
  kh_ram_registry_pkg::ram_handle btb_bank[BTB_BANKS];
  int unsigned reads_done;
  int unsigned checked_per_read[$];
  int unsigned foreign_per_read[$];
  int unsigned code_errors;
  int unsigned foreign_total;
  bit foreign_seen[string];
  int unsigned foreign_of_other_set;
  int unsigned foreign_unmatched;
  longint unsigned cycle;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name == "btb_set_ways";
  endfunction

  // No upsets, no register traffic, a back end that is always ready
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    busy = 1;
    itlb_min_latency = 1;
    itlb_max_latency = 4;
    l1i_min_latency = 1;
    l1i_max_latency = 6;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    commit_latency = 2;
    mispredict_max_delay = 20;
    evict_percent = 0;
    flush_permille = 0;
    flush_pair_permille = 0;
    target_fault_permille = 0;
    apb_permille = 0;
    safe_pin_permille = 0;
    return 1;
  endfunction

  // Plain instruction that decodes as legal, with no transfer and no system or CSR operation
  function automatic logic [31:0] draw_plain(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    for (int attempt = 0; attempt < DRAW_ATTEMPTS; attempt++) begin
      logic [31:0] bits;
      uop_t decoded;
      bits = compressed ? {16'h0, rand_inst16(pick(0, 2))}
                        : rand_inst32(inst_class_e'(pick(0, CLASS_COUNT - 1)));
      decoded = kh_ref_pkg::decode(pc, bits);
      if (!decoded.trap && decoded.cfi == CFI_NONE
          && !(decoded.op inside {OP_FENCE_I, OP_CSR, OP_SYSTEM, OP_TRAP}))
        return bits;
    end
    fail($sformatf("no plain %s instruction drawn for %h", compressed ? "compressed" : "full-size", pc));
    return 32'h0000_0013;
  endfunction

  function automatic void add_transfer(logic [PC_WIDTH-1:0] pc, logic [31:0] bits, cfi_kind_e kind,
                                       behaviour_e behaviour, int trips, logic [PC_WIDTH-1:0] target,
                                       bit direct);
    /*verilator no_inline_task*/
    transfer_t record;
    add_slot(pc, bits, SLOT_PLAIN);
    record.length = (bits[1:0] == 2'b11) ? 4 : 2;
    record.kind = kind;
    record.behaviour = behaviour;
    record.trips = trips;
    record.target = target;
    record.direct = direct;
    transfers[pc] = record;
  endfunction

  // Earlier instruction start between 8 and limit bytes back, or the pc itself if none
  function automatic logic [PC_WIDTH-1:0] loop_target(logic [PC_WIDTH-1:0] pc, int limit);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] candidates[$];
    for (int i = code.size() - 1; i >= 0; i--) begin
      if (pc - code[i].pc > limit) break;
      if (pc - code[i].pc >= 8) candidates.push_back(code[i].pc);
    end
    if (candidates.size() == 0) return pc;
    return candidates[pick(0, candidates.size() - 1)];
  endfunction

  function automatic int link_register();
    /*verilator no_inline_task*/
    return chance(80) ? 1 : 5;
  endfunction

  function automatic int plain_register();
    /*verilator no_inline_task*/
    int choices[6] = '{6, 7, 10, 11, 12, 28};
    return choices[pick(0, 5)];
  endfunction

  // One transfer at pc; forward targets are filled in after layout
  function automatic logic [PC_WIDTH-1:0] emit_transfer(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    int draw = pick(0, 99);
    role_e role;
    logic [31:0] bits;
    if (draw < 25) role = ROLE_LOOP;
    else if (draw < 55) role = ROLE_FORWARD;
    else if (draw < 65) role = ROLE_JUMP;
    else if (draw < 75) role = ROLE_CALL;
    else if (draw < 80) role = ROLE_CALL_INDIRECT;
    else if (draw < 90) role = ROLE_RETURN;
    else role = ROLE_INDIRECT;

    case (role)
      ROLE_LOOP: begin
        logic [PC_WIDTH-1:0] target = loop_target(pc, compressed ? 120 : 200);
        int trips = pick(2, 5);
        if (target == pc) return emit_plain_at(pc, compressed);
        if (compressed) bits = {16'h0, enc_cbranch(chance(50), pick(0, 7), int'(target - pc))};
        else bits = enc_b(int'(target - pc), rand_reg(), rand_reg(), chance(50) ? 1 : 0);
        add_transfer(pc, bits, CFI_BRANCH, BEHAVIOUR_LOOP, trips, target, 1);
      end
      ROLE_FORWARD: begin
        behaviour_e behaviour = behaviour_e'(pick(BEHAVIOUR_ALWAYS, BEHAVIOUR_RANDOM));
        if (compressed) bits = {16'h0, enc_cbranch(chance(50), pick(0, 7), 0)};
        else bits = enc_b(0, rand_reg(), rand_reg(), 4);
        add_transfer(pc, bits, CFI_BRANCH, behaviour, 0, '0, 1);
        pending_forward.push_back(pc);
      end
      ROLE_JUMP: begin
        if (compressed) bits = {16'h0, enc_cj(0)};
        else bits = enc_j(0, 0);
        add_transfer(pc, bits, CFI_JUMP, BEHAVIOUR_ALWAYS, 0, '0, 1);
        pending_forward.push_back(pc);
      end
      ROLE_CALL: begin
        compressed = 0;
        bits = enc_j(0, link_register());
        add_transfer(pc, bits, CFI_CALL, BEHAVIOUR_ALWAYS, 0, '0, 1);
        pending_forward.push_back(pc);
      end
      ROLE_CALL_INDIRECT: begin
        if (compressed) bits = {16'h0, 4'b1001, 5'(plain_register()), 5'b0, 2'b10};
        else bits = enc_i(0, plain_register(), 0, link_register(), 7'h67);
        add_transfer(pc, bits, CFI_CALL_INDIRECT, BEHAVIOUR_ALWAYS, 0, '0, 0);
      end
      ROLE_RETURN: begin
        if (compressed) bits = {16'h0, 4'b1000, 5'(link_register()), 5'b0, 2'b10};
        else bits = enc_i(0, link_register(), 0, 0, 7'h67);
        add_transfer(pc, bits, CFI_RETURN, BEHAVIOUR_ALWAYS, 0, '0, 0);
      end
      default: begin
        if (compressed) bits = {16'h0, 4'b1000, 5'(plain_register()), 5'b0, 2'b10};
        else bits = enc_i(pick(0, 2047), plain_register(), 0, 0, 7'h67);
        add_transfer(pc, bits, CFI_INDIRECT, BEHAVIOUR_ALWAYS, 0, '0, 0);
      end
    endcase
    return pc + ((bits[1:0] == 2'b11) ? 4 : 2);
  endfunction

  function automatic logic [PC_WIDTH-1:0] emit_plain_at(logic [PC_WIDTH-1:0] pc, bit compressed);
    /*verilator no_inline_task*/
    add_slot(pc, draw_plain(pc, compressed), SLOT_PLAIN);
    return pc + (compressed ? 2 : 4);
  endfunction

  // Point each forward transfer at a later instruction start within its reach
  function automatic void patch_forward();
    /*verilator no_inline_task*/
    int index_of[logic [PC_WIDTH-1:0]];
    foreach (code[i]) index_of[code[i].pc] = i;
    foreach (pending_forward[p]) begin
      logic [PC_WIDTH-1:0] pc = pending_forward[p];
      transfer_t record = transfers[pc];
      logic [31:0] bits = code[index_of[pc]].bits;
      longint limit;
      int first = index_of[pc] + 1;
      int last = first;
      case (record.kind)
        CFI_BRANCH: limit = record.length == 2 ? 250 : 400;
        CFI_JUMP: limit = 800;
        default: limit = CODE_BYTES;
      endcase
      while (last + 1 < code.size() && longint'(code[last + 1].pc - pc) <= limit) last++;
      record.target = code[pick(first, last)].pc;
      case (record.kind)
        CFI_BRANCH:
          if (record.length == 2) bits = {16'h0, enc_cbranch(bits[13], bits[9:7], int'(record.target - pc))};
          else bits = enc_b(int'(record.target - pc), bits[24:20], bits[19:15], bits[14:12]);
        default:
          if (record.length == 2) bits = {16'h0, enc_cj(int'(record.target - pc))};
          else bits = enc_j(int'(record.target - pc), bits[11:7]);
      endcase
      code[index_of[pc]].bits = bits;
      put_inst(pc, bits);
      transfers[pc] = record;
    end
  endfunction

  // Every transfer must decode as the kind, length and target it was laid out with
  function automatic void check_layout();
    /*verilator no_inline_task*/
    foreach (transfers[pc]) begin
      uop_t decoded = kh_ref_pkg::decode(pc, bits_at(pc));
      if (decoded.trap || decoded.cfi != transfers[pc].kind
          || (decoded.compressed ? 2 : 4) != transfers[pc].length
          || (transfers[pc].direct && pc + sext_imm(decoded.imm) != transfers[pc].target))
        fail($sformatf("layout: transfer at %h decodes as %s, laid out as %s", pc, decoded.cfi.name(),
                       transfers[pc].kind.name()));
      kind_count[transfers[pc].kind]++;
    end
  endfunction

  // Committed path: loops run their trips, forward branches keep their behaviour, returns go
  // back to their call, and indirect transfers go to a random instruction
  function automatic void walk_program(int length);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc = ROW_BASE;
    logic [PC_WIDTH-1:0] stack[$];
    int trips_done[logic [PC_WIDTH-1:0]];
    trace.delete();
    for (int step = 0; step < length; step++) begin
      logic [PC_WIDTH-1:0] next;
      logic [31:0] bits = bits_at(pc);
      trace.push_back(pc);
      next = pc + ((bits[1:0] == 2'b11) ? 4 : 2);
      if (transfers.exists(pc)) begin
        transfer_t record = transfers[pc];
        case (record.kind)
          CFI_BRANCH: begin
            bit taken;
            case (record.behaviour)
              BEHAVIOUR_LOOP: begin
                if (!trips_done.exists(pc)) trips_done[pc] = 0;
                trips_done[pc]++;
                taken = trips_done[pc] < record.trips;
                if (!taken) trips_done[pc] = 0;
              end
              BEHAVIOUR_ALWAYS: taken = 1;
              BEHAVIOUR_NEVER: taken = 0;
              default: taken = chance(50);
            endcase
            if (taken) next = record.target;
          end
          CFI_JUMP: next = record.target;
          CFI_CALL: begin
            if (stack.size() < 64) stack.push_back(next);
            next = record.target;
          end
          CFI_CALL_INDIRECT: begin
            if (stack.size() < 64) stack.push_back(next);
            next = random_start();
          end
          CFI_RETURN: next = stack.size() > 0 ? stack.pop_back() : random_start();
          default: next = random_start();
        endcase
      end
      pc = next;
    end
  endfunction

  // Windows of the code by the sets that blocks starting in either half give them
  function automatic void map_sets();
    /*verilator no_inline_task*/
    foreach (set_windows[s]) set_windows[s].delete();
    for (logic [PC_WIDTH-1:0] window = ROW_BASE; window < ROW_BASE + CODE_BYTES; window += WINDOW_BYTES) begin
      for (int half = 0; half < BTB_START_CLASSES; half++) begin
        logic [9:0] set = kh_ref_pkg::reference_btb_set(window + PC_WIDTH'(BTB_START_BYTES * half), window);
        bit listed = 0;
        for (int i = 0; i < set_windows[set].size(); i++) listed |= set_windows[set][i] == window;
        if (!listed) set_windows[set].push_back(window);
      end
    end
  endfunction

  // Code: 6 KB from the base, one instruction in five a transfer, the last a jump back to the base
  function automatic void row_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc = ROW_BASE;
    logic [PC_WIDTH-1:0] last = ROW_BASE + CODE_BYTES - 4;
    region_low = ROW_BASE;
    region_high = ROW_BASE + CODE_BYTES;
    while (pc + 4 <= last) begin
      bit compressed = chance(COMPRESSED_PERCENT);
      if (pc != ROW_BASE && chance(TRANSFER_PERCENT)) pc = emit_transfer(pc, compressed);
      else pc = emit_plain_at(pc, compressed);
    end
    while (pc < last) pc = emit_plain_at(pc, 1'b1);
    add_transfer(last, enc_j(int'(ROW_BASE - last), 0), CFI_JUMP, BEHAVIOUR_ALWAYS, 0, ROW_BASE, 1);
    patch_forward();
    check_layout();
    foreach (code[i]) if (code[i].length == 2) compressed_count++;
    map_sets();
    walk_program(TRACE_LENGTH);
    $display("program: %0d instructions in %0d bytes from %h, %0d compressed, %0d transfers: %0d branches, %0d jumps, %0d calls, %0d indirect calls, %0d returns, %0d indirect jumps",
             code.size(), CODE_BYTES, ROW_BASE, compressed_count, transfers.num(), kind_count[CFI_BRANCH],
             kind_count[CFI_JUMP], kind_count[CFI_CALL], kind_count[CFI_CALL_INDIRECT], kind_count[CFI_RETURN],
             kind_count[CFI_INDIRECT]);
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    transfers.delete();
    pending_forward.delete();
    row_program();
    return 1;
  endfunction

  // Commit latency drawn again every cycle, 2 to 8 cycles after delivery
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle = 0;
    else begin
      cycle++;
      if (active_test != "") commit_latency = pick(2, 8);
    end
  end

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && error_count == 0 && !tb.backend.done;
  endfunction

  task automatic wait_cycles(int cycles);
    /*verilator no_inline_task*/
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wr(string register, logic [31:0] value);
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of(register), value, 4'b1111);
  endtask

  task automatic field(string register, string name, output logic [31:0] value);
    /*verilator no_inline_task*/
    logic [31:0] raw;
    tb.apb.read_data(offset_of(register), raw);
    value = get(raw, register, name);
  endtask

  // Poll a status bit until it holds a value; 0 if the limit passed first
  task automatic wait_field(string register, string name, logic [31:0] expected, longint unsigned limit,
                            output bit reached);
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint unsigned start = cycle;
    reached = 0;
    while (cycle - start < limit && running()) begin
      field(register, name, value);
      if (value == expected) begin
        reached = 1;
        return;
      end
      wait_cycles(16);
    end
  endtask

  function automatic bit find_banks();
    /*verilator no_inline_task*/
    for (int bank = 0; bank < BTB_BANKS; bank++) begin
      string path = $sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", bank);
      btb_bank[bank] = kh_ram_registry_pkg::lookup(path);
      if (btb_bank[bank] == null) begin
        fail($sformatf("no RAM hook at %s", path));
        return 0;
      end
      if (btb_bank[bank].depth != BTB_BANK_ROWS || btb_bank[bank].width != BTB_ROW_WIDTH) begin
        fail($sformatf("%s is %0d x %0d, expected %0d x %0d", path, btb_bank[bank].depth, btb_bank[bank].width,
                       BTB_BANK_ROWS, BTB_ROW_WIDTH));
        return 0;
      end
    end
    return 1;
  endfunction

  // Why a valid way does not belong in its set, or "" when some window of the set holds it
  function automatic string way_fault(int set, btb_entry_t entry);
    /*verilator no_inline_task*/
    string reason = "no window of the code has this set";
    for (int i = 0; i < set_windows[set].size(); i++) begin
      logic [PC_WIDTH-1:0] window = set_windows[set][i];
      logic [PC_WIDTH-1:0] pc = window + PC_WIDTH'(2 * entry.offset);
      transfer_t record;
      if (entry.tag != kh_ref_pkg::reference_btb_tag(window)) begin
        reason = $sformatf("tag %h differs from %h of window %h", entry.tag,
                           kh_ref_pkg::reference_btb_tag(window), window);
        continue;
      end
      if (!transfers.exists(pc)) begin
        reason = $sformatf("no transfer at %h of window %h", pc, window);
        continue;
      end
      record = transfers[pc];
      if (record.length != (entry.compressed ? 2 : 4)) begin
        reason = $sformatf("%0d-byte claim on the %0d-byte %s at %h", entry.compressed ? 2 : 4, record.length,
                           record.kind.name(), pc);
        continue;
      end
      if (record.kind != entry.cfi) begin
        reason = $sformatf("kind %s on the %s at %h", entry.cfi.name(), record.kind.name(), pc);
        continue;
      end
      if (record.direct && {record.target[PC_WIDTH-1:BTB_TARGET_WIDTH+1], entry.target, 1'b0} != record.target)
      begin
        reason = $sformatf("target %h on the %s at %h to %h", {entry.target, 1'b0}, record.kind.name(), pc,
                           record.target);
        continue;
      end
      return "";
    end
    return reason;
  endfunction

  // Window of another set whose transfer the way matches, or "" if none does
  function automatic string foreign_origin(int set, btb_entry_t entry);
    /*verilator no_inline_task*/
    for (logic [PC_WIDTH-1:0] window = ROW_BASE; window < ROW_BASE + CODE_BYTES; window += WINDOW_BYTES) begin
      logic [PC_WIDTH-1:0] pc = window + PC_WIDTH'(2 * entry.offset);
      logic [9:0] first = kh_ref_pkg::reference_btb_set(window, window);
      logic [9:0] second = kh_ref_pkg::reference_btb_set(window + PC_WIDTH'(BTB_START_BYTES), window);
      if (first == set || second == set) continue;
      if (entry.tag != kh_ref_pkg::reference_btb_tag(window) || !transfers.exists(pc)) continue;
      if (transfers[pc].length != (entry.compressed ? 2 : 4) || transfers[pc].kind != entry.cfi) continue;
      return $sformatf("the %s at %h of window %h (sets %0d and %0d)", transfers[pc].kind.name(), pc, window, first,
                       second);
    end
    return "";
  endfunction

  // Read every row of the four banks and check each way against the program
  function automatic void check_rows();
    /*verilator no_inline_task*/
    int unsigned checked = 0;
    int unsigned foreign = 0;
    int unsigned bad_codes = 0;
    int unsigned shown = 0;
    reads_done++;
    for (int set = 0; set < BTB_SETS; set++) begin
      kh_ram_registry_pkg::word_t row_bits = btb_bank[set % BTB_BANKS].peek(set / BTB_BANKS);
      for (int way = 0; way < BTB_WAYS; way++) begin
        logic [BTB_CODE_WIDTH-1:0] stored = row_bits[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH];
        btb_entry_t entry = btb_entry_t'(stored[kh_ecc_pkg::SECDED_DATA_WIDTH-1:0]);
        string reason;
        if (stored !== kh_ecc_pkg::secded_encode(stored[kh_ecc_pkg::SECDED_DATA_WIDTH-1:0])) begin
          bad_codes++;
          if (shown++ < SHOWN_FAULTS)
            $display("btb rows: read %0d, set %0d way %0d holds %h, whose check bits are not its code", reads_done,
                     set, way, stored);
          continue;
        end
        if (!entry.valid) continue;
        checked++;
        reason = way_fault(set, entry);
        if (reason == "") continue;
        foreign++;
        begin
          string origin = foreign_origin(set, entry);
          string key = $sformatf("%0d %0d %h", set, way, stored);

          // Count each foreign way once, however many reads find it
          if (!foreign_seen.exists(key)) begin
            foreign_seen[key] = 1;
            if (origin != "") foreign_of_other_set++;
            else foreign_unmatched++;
          end
          if (shown++ < SHOWN_FAULTS)
            $display("btb rows: read %0d, set %0d way %0d: offset %0d %s compressed %0d tag %h target %h: %s; %s",
                     reads_done, set, way, entry.offset, entry.cfi.name(), entry.compressed, entry.tag,
                     {entry.target, 1'b0}, reason,
                     origin != "" ? {"it matches ", origin} : "it matches no transfer of the code");
        end
      end
    end
    if (shown > SHOWN_FAULTS) $display("btb rows: read %0d, %0d more faults not shown", reads_done, shown - SHOWN_FAULTS);
    checked_per_read.push_back(checked);
    foreign_per_read.push_back(foreign);
    foreign_total += foreign;
    code_errors += bad_codes;
    $display("progress: cycle %0d, BTB read %0d of %0d: %0d valid ways checked, %0d foreign, %0d ways with bad check bits",
             cycle, reads_done, ROUNDS, checked, foreign, bad_codes);
  endfunction

  task automatic run_test();
    bit reached;
    if (!find_banks()) return;
    $display("progress: a valid way passes when a window of the code whose first-half or second-half set is the way's set has the way's tag and, at the way's halfword, a transfer of the way's length and kind (the reference decode of the instruction), with the way's target for a direct transfer; every way must also hold a clean code");

    wait_field("STATUS", "INIT_DONE", 1, INIT_LIMIT, reached);
    if (!running()) return;
    if (!reached) begin
      fail($sformatf("STATUS.INIT_DONE still low %0d cycles after reset", INIT_LIMIT));
      return;
    end
    wr("SLICE_INTERVAL", FAST_INTERVAL);
    $display("progress: cycle %0d, init sweep done, SLICE_INTERVAL %0d", cycle, FAST_INTERVAL);

    for (int round = 0; round < ROUNDS && running(); round++) begin
      logic [31:0] slice;
      if (round > 0) wr("BIST_CONTROL", 1);
      wait_cycles(BIST_CYCLES);
      wr("BIST_CONTROL", 0);
      wait_cycles(QUIET_CYCLES);

      // A run still offline would show March patterns, so wait for it to end
      wait_field("STATUS", "BIST_RUNNING", 0, OFFLINE_LIMIT, reached);
      if (!running()) break;
      if (!reached) begin
        fail($sformatf("STATUS.BIST_RUNNING still high %0d cycles after BIST_CONTROL.ENABLE was cleared",
                       QUIET_CYCLES + OFFLINE_LIMIT));
        break;
      end
      field("BIST_SLICE", "SLICE", slice);
      $display("progress: cycle %0d, round %0d, BIST off, last slice %0d, trace position %0d", cycle, round + 1,
               slice, tb.backend.committed_position);
      check_rows();
    end
    if (running()) tb.backend.done = 1;
  endtask

  task automatic run_events(string name);
    if (!is_test(name)) return;
    run_test();
    busy = 0;
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    require(reads_done == ROUNDS, $sformatf("%0d BTB reads made, %0d planned", reads_done, ROUNDS));
    foreach (checked_per_read[i])
      require(checked_per_read[i] > 0, $sformatf("valid BTB ways found in read %0d", i + 1));
    require(code_errors == 0, $sformatf("every BTB way holds a clean code (%0d do not)", code_errors));
    require(foreign_total == 0,
            $sformatf("every valid BTB way holds a transfer of a window of its set (%0d foreign ways, found %0d times in %0d reads, %0d of them matching a transfer of another set)",
                      foreign_seen.num(), foreign_total, reads_done, foreign_of_other_set));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    string checked_list = "";
    string foreign_list = "";
    if (active_test == "") return;
    foreach (checked_per_read[i]) begin
      checked_list = {checked_list, i > 0 ? " " : "", $sformatf("%0d", checked_per_read[i])};
      foreign_list = {foreign_list, i > 0 ? " " : "", $sformatf("%0d", foreign_per_read[i])};
    end
    $display("btb rows: valid ways checked per read: %s", checked_list);
    $display("btb rows: foreign ways per read: %s (%0d distinct, %0d matching a transfer of another set, %0d matching none)",
             foreign_list, foreign_seen.num(), foreign_of_other_set, foreign_unmatched);
  endfunction

endmodule
