// Prediction tests: planted BTB entries, return stack, short loops and kernel throughput

module kh_predict_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic              [RENAME_WIDTH-1:0]    rename_valid,
    input uop_t              [RENAME_WIDTH-1:0]    rename_uop,
    input logic                                    rename_ready,
    input logic                                    redirect_valid,
    input backend_redirect_t                       redirect
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] CODE_BASE = 40'h00_8000_0000;
  localparam string BPU_SCOPE = "tb.dut.u_bpu.";
  localparam int unsigned LOOP_UOPS = 7;
  localparam int unsigned LOOP_PASSES = 300;
  localparam int unsigned LOOP_FIRST_MEASURED = 100;
  localparam int unsigned LOOP_LAST_MEASURED = 290;
  localparam int unsigned RAS_ROUNDS = 200;
  localparam int unsigned RAS_WARMUP_ROUNDS = 10;
  localparam int unsigned PLANT_WARMUP_UOPS = 500;
  localparam int unsigned PLANT_ROUNDS = 60;
  localparam int unsigned PLANT_CONFIRM_TRIES = 100;
  localparam int unsigned ECC_FLIPS = 10;
  localparam int unsigned ECC_PASS_LIMIT = 8;
  localparam int unsigned REPLAY_MARGIN = 512;

  // Kinds of planted BTB entries
  typedef enum int {
    PLANT_SECOND_BRANCH_INSIDE,
    PLANT_END_INSIDE,
    PLANT_WRONG_KIND,
    PLANT_WRONG_TARGET,
    PLANT_STRADDLE_JUMP,
    PLANT_KINDS
  } plant_kind_e;

  // FTQ training counters
  typedef struct {
    logic [PERF_COUNTER_WIDTH-1:0] btb_drop;
    logic [PERF_COUNTER_WIDTH-1:0] bimodal_drop;
    logic [PERF_COUNTER_WIDTH-1:0] tage_drop[4];
    logic [PERF_COUNTER_WIDTH-1:0] itc_drop;
    logic [PERF_COUNTER_WIDTH-1:0] btb_force;
  } training_counters_t;

  // Counter snapshot at a trace position
  typedef struct {
    int              position;
    longint unsigned cycles;
    longint unsigned uops;
    logic [PERF_COUNTER_WIDTH-1:0] decode_count;
    logic [PERF_COUNTER_WIDTH-1:0] cache_count;
    training_counters_t training;
  } snapshot_t;

  // Measured stretch of the committed path
  typedef struct {
    string     label;
    int        first;
    int        last;
    bit        started;
    bit        ended;
    snapshot_t start;
    snapshot_t stop;
  } stretch_t;

  stretch_t stretches[$];

  // Arrays reached through the registry
  kh_ram_registry_pkg::ram_handle btb_bank[$];
  kh_ram_registry_pkg::ram_handle bimodal_bank[$];
  bit banks_confirmed;
  int unsigned plants_skipped_offline;
  int bank_evidence;
  int bank_contrary;

  // Planting
  int unsigned plants[PLANT_KINDS];
  int unsigned plant_rounds;
  int unsigned planted_taken_followed;
  int unsigned jalr_plants;
  bit planted_target[logic [PC_WIDTH-1:0]];
  bit planted_at[logic [PC_WIDTH-1:0]][logic [PC_WIDTH-1:0]];
  bit committed_pc[logic [PC_WIDTH-1:0]];
  logic [PC_WIDTH-1:0] code_low;
  logic [PC_WIDTH-1:0] code_high;
  logic [PC_WIDTH-1:0] straddle_windows[$];
  int unsigned straddle_jumps_seen;
  bit straddle_self;

  // Mispredict redirects by transfer kind, all and after the warm-up
  int unsigned mispredicts_by_kind[8];
  int unsigned warm_mispredicts_by_kind[8];
  int warmup_position;
  int unsigned warm_returns_committed;
  int unsigned returns_at_warmup;
  bit warm_seen;

  // Return-stack program shape
  int unsigned call_sites;
  int unsigned max_depth;

  // Loop offsets
  int loop_start_position[16];
  logic [PC_WIDTH-1:0] loop_start_pc[16];

  string kernel_name;

  // Replays of the committed path
  logic [PC_WIDTH-1:0] pass_trace[$];
  bit replay_enabled;
  bit flip_replay;
  int unsigned passes;
  int pass_jalrs[$];
  int jalr_positions[$];

  function automatic training_counters_t read_training();
    /*verilator no_inline_task*/
    training_counters_t value;
    value.btb_drop = tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count;
    value.bimodal_drop = tb.dut.u_ftq.u_train.u_bimodal_queue.queue_drop_count;
    value.tage_drop[0] = tb.dut.u_ftq.u_train.g_tage_queue[0].u_tage_queue.queue_drop_count;
    value.tage_drop[1] = tb.dut.u_ftq.u_train.g_tage_queue[1].u_tage_queue.queue_drop_count;
    value.tage_drop[2] = tb.dut.u_ftq.u_train.g_tage_queue[2].u_tage_queue.queue_drop_count;
    value.tage_drop[3] = tb.dut.u_ftq.u_train.g_tage_queue[3].u_tage_queue.queue_drop_count;
    value.itc_drop = tb.dut.u_ftq.u_train.u_itc_queue.queue_drop_count;
    value.btb_force = tb.dut.u_ftq.u_train.u_btb.btb_force_count;
    return value;
  endfunction

  function automatic snapshot_t snap();
    /*verilator no_inline_task*/
    snapshot_t value;
    value.position = tb.backend.committed_position;
    value.cycles = run_cycles;
    value.uops = committed_uops;
    value.decode_count = tb.probe.decode_count;
    value.cache_count = tb.probe.cache_count;
    value.training = read_training();
    return value;
  endfunction

  function automatic void add_stretch(string label, int first, int last);
    /*verilator no_inline_task*/
    stretch_t stretch;
    stretch.label = label;
    stretch.first = first;
    stretch.last = last;
    stretch.started = 0;
    stretch.ended = 0;
    stretches.push_back(stretch);
  endfunction

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"btb_bogus_kernel", "btb_bogus_random", "btb_straddle_jump", "ras_leaf_calls",
                        "loop7_offsets", "throughput", "btb_ecc_replay"};
  endfunction

  // Port and position monitor
  always @(posedge clk) begin
    if (rst_n) begin
      int position;
      position = tb.backend.committed_position;

      foreach (stretches[i]) begin
        if (!stretches[i].started && position >= stretches[i].first) begin
          stretches[i].started = 1;
          stretches[i].start = snap();
        end
        if (stretches[i].started && !stretches[i].ended && position >= stretches[i].last) begin
          stretches[i].ended = 1;
          stretches[i].stop = snap();
        end
      end

      // Another pass of the trace while too few planting rounds or flips have run
      if (replay_enabled && (flip_replay ? flips_short() && passes < ECC_PASS_LIMIT : plant_rounds < PLANT_ROUNDS) &&
          tb.backend.position + REPLAY_MARGIN >= trace.size())
        add_pass();

      if (!warm_seen && warmup_position > 0 && position >= warmup_position) begin
        warm_seen = 1;
        returns_at_warmup = cfi_count[CFI_RETURN];
      end

      if (redirect_valid && redirect.kind == REDIRECT_MISPREDICT) begin
        mispredicts_by_kind[redirect.cfi]++;
        if (warm_seen) warm_mispredicts_by_kind[redirect.cfi]++;
        if (warm_seen && redirect.cfi == CFI_RETURN)
          $display("progress: return at %h mispredicted after the warm-up, restart at %h", redirect.pc,
                   redirect.target);
      end

      if (rename_ready && !redirect_valid) begin
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (!rename_valid[lane]) continue;
          if (rename_uop[lane].pred_taken && planted_at.exists(rename_uop[lane].pc)
              && planted_at[rename_uop[lane].pc].exists(rename_uop[lane].pred_target)
              && is_jalr(real_kind(rename_uop[lane].pc))) begin
            planted_taken_followed++;
            if (tb.backend.verbose)
              $display("cycle %0d: JALR at %h followed its planted target %h", tb.backend.cycle,
                       rename_uop[lane].pc, rename_uop[lane].pred_target);
          end
          foreach (straddle_windows[w]) begin
            if (rename_uop[lane].pc == straddle_windows[w] + 30 && !rename_uop[lane].compressed)
              straddle_jumps_seen++;
          end
        end
      end
    end
  end

  // Knobs of each test, before plusargs
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    case (name)
      "btb_bogus_kernel", "btb_bogus_random", "btb_straddle_jump", "btb_ecc_replay": watchdog_cycles = 5000;
      "ras_leaf_calls", "loop7_offsets", "throughput": begin
        l1i_max_latency = 2;
        l1i_ready_percent = 100;
        itlb_max_latency = 1;
        itlb_ready_percent = 100;
      end
      default: ;
    endcase
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 20;
    commit_latency = 6;
    return 1;
  endfunction

  // Instruction-start map
  // Walk from a known instruction start and record every start up to the limit
  function automatic void starts_from(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] limit,
                                      ref logic [PC_WIDTH-1:0] starts[$]);
    /*verilator no_inline_task*/
    starts.delete();
    for (int step = 0; step < 40 && pc < limit; step++) begin
      starts.push_back(pc);
      pc += kh_ref_pkg::instruction_length(pc);
    end
  endfunction

  function automatic bit is_jalr(cfi_kind_e kind);
    /*verilator no_inline_task*/
    return kind inside {CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN};
  endfunction

  // Append one pass of the committed path, entered by a flush after the last instruction
  function automatic void add_pass();
    /*verilator no_inline_task*/
    flush_after[trace.size() - 1] = 1;
    foreach (pass_jalrs[i]) jalr_positions.push_back(trace.size() + pass_jalrs[i]);
    foreach (pass_trace[i]) trace.push_back(pass_trace[i]);
    passes++;
    $display("progress: pass %0d of the trace appended after %0d planting rounds and %0d flips, trace of %0d", passes,
             plant_rounds, ecc_flips[1] + ecc_flips[2], trace.size());
  endfunction

  function automatic cfi_kind_e real_kind(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    uop_t decoded;
    decoded = kh_ref_pkg::expected_uop(pc);
    return decoded.trap ? CFI_NONE : decoded.cfi;
  endfunction

  // BTB rows
  function automatic btb_entry_t make_entry(logic [PC_WIDTH-1:0] window, int position, cfi_kind_e kind,
                                            bit compressed, logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    btb_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.offset = HALFWORD_INDEX_WIDTH'(position);
    entry.cfi = kind;
    entry.compressed = compressed;
    entry.tag = kh_ref_pkg::reference_btb_tag(window);
    entry.target = target[BTB_TARGET_WIDTH:1];
    return entry;
  endfunction

  // Plant the way in the window's set for every start half, so that any block reading the
  // window meets it
  function automatic void plant_way(logic [PC_WIDTH-1:0] window, btb_entry_t entry, int way,
                                    bit first_at_position = 1'b0);
    /*verilator no_inline_task*/
    for (int start = 0; start < BTB_START_CLASSES; start++) begin
      logic [BTB_SET_WIDTH-1:0] set;
      kh_ram_registry_pkg::word_t row_bits;
      int unsigned row;
      set = kh_ref_pkg::reference_btb_set(window + PC_WIDTH'(BTB_START_BYTES * start), window);
      row = set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH];
      row_bits = btb_bank[set[BTB_BANK_WIDTH-1:0]].peek(row);

      // Clear lower ways at the same position, because the lowest way there is the one predicted
      // and an earlier plant would otherwise hide this one
      if (first_at_position) begin
        for (int lower = 0; lower < way; lower++) begin
          logic [BTB_CODE_WIDTH-1:0] code;
          btb_entry_t held;
          code = row_bits[BTB_CODE_WIDTH*lower+:BTB_CODE_WIDTH];
          held = btb_entry_t'(code[kh_ecc_pkg::SECDED_DATA_WIDTH-1:0]);
          if (held.valid && held.offset == entry.offset)
            row_bits[BTB_CODE_WIDTH*lower+:BTB_CODE_WIDTH] = kh_ecc_pkg::secded_encode(btb_entry_t'('0));
        end
      end
      row_bits[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH] = kh_ecc_pkg::secded_encode(entry);
      btb_bank[set[BTB_BANK_WIDTH-1:0]].poke(row, row_bits);
    end
    planted_at[window + 2 * entry.offset][{entry.target, 1'b0}] = 1;
    if (tb.backend.verbose)
      $display("cycle %0d: planted in window %h way %0d: position %0d %s compressed %0d target %h", tb.backend.cycle,
               window, way, entry.offset, entry.cfi.name(), entry.compressed, {entry.target, 1'b0});
  endfunction

  // Both bimodal slots of a window strongly not taken, counter 0 with even parity
  function automatic void plant_not_taken(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    logic [BIMODAL_ROW_WIDTH-1:0] row;
    row = bimodal_row(window);
    bimodal_bank[row[0]].poke(row[BIMODAL_ROW_WIDTH-1:1], '0);
  endfunction

  // A wrong target is never a committed PC, so no trained predictor can give it by chance
  function automatic logic [PC_WIDTH-1:0] bogus_target(bit off_path = 1'b0);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] target;
    for (int tries = 0; tries < 64; tries++) begin
      target = code_low + 2 * PC_WIDTH'($urandom_range(int'((code_high - code_low) / 2), 0));
      if (!off_path || !committed_pc.exists(target)) break;
    end
    planted_target[target] = 1;
    return target;
  endfunction

  function automatic cfi_kind_e random_transfer();
    /*verilator no_inline_task*/
    return cfi_kind_e'($urandom_range(CFI_RETURN, CFI_BRANCH));
  endfunction

  // BTB and bimodal banks at the places their backdoor maps give
  function automatic bit find_one(string path, int unsigned depth, int unsigned width,
                                  ref kh_ram_registry_pkg::ram_handle banks[$]);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    ram = kh_ram_registry_pkg::lookup(path);
    if (ram == null || ram.depth != depth || ram.width != width) begin
      $display("progress: no RAM wrapper of %0d x %0d at %s", depth, width, path);
      return 0;
    end
    banks.push_back(ram);
    return 1;
  endfunction

  function automatic bit find_banks();
    /*verilator no_inline_task*/
    bit found;
    found = 1;
    btb_bank.delete();
    bimodal_bank.delete();
    for (int bank = 0; bank < BTB_BANKS; bank++)
      found &= find_one($sformatf("%su_btb.g_bank[%0d].u_ram", BPU_SCOPE, bank), BTB_BANK_ROWS, BTB_ROW_WIDTH,
                        btb_bank);
    for (int bank = 0; bank < 2; bank++)
      found &= find_one($sformatf("%su_tage.g_bimodal_bank[%0d].u_ram", BPU_SCOPE, bank), BIMODAL_BANK_ROWS,
                        BRANCH_SLOTS * 3, bimodal_bank);
    if (found) $display("progress: BTB banks at %su_btb.g_bank[0..3].u_ram, bimodal banks at %su_tage.g_bimodal_bank[0..1].u_ram",
                        BPU_SCOPE, BPU_SCOPE);
    else begin
      $display("progress: %0d RAM wrappers registered", kh_ram_registry_pkg::rams.size());
      foreach (kh_ram_registry_pkg::rams[i]) begin
        kh_ram_registry_pkg::ram_handle ram;
        ram = kh_ram_registry_pkg::rams[i];
        $display("progress:   %s, %0d x %0d", ram.path, ram.depth, ram.width);
      end
    end
    return found;
  endfunction

  // Check the backdoor map against the ways the design trained: a clean valid way in bank b, row r
  // belongs to set {r, b}, which holds a window for each start half, so its tag and offset must
  // name a real transfer of its kind in the window whose tag it carries
  function automatic void check_bank_order();
    /*verilator no_inline_task*/
    bank_evidence = 0;
    bank_contrary = 0;
    for (int bank = 0; bank < BTB_BANKS; bank++) begin
      for (int row = 0; row < BTB_BANK_ROWS; row++) begin
        kh_ram_registry_pkg::word_t row_bits;
        row_bits = btb_bank[bank].peek(row);
        for (int way = 0; way < BTB_WAYS; way++) begin
          logic [BTB_CODE_WIDTH-1:0] code;
          btb_entry_t entry;
          code = row_bits[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH];
          entry = btb_entry_t'(code[kh_ecc_pkg::SECDED_DATA_WIDTH-1:0]);
          if (kh_ecc_pkg::secded_encode(entry) != code || !entry.valid) continue;
          for (logic [PC_WIDTH-1:0] window = {code_low[PC_WIDTH-1:15], 15'b0}; window < code_high; window += 40'h8000) begin
            logic [PC_WIDTH-1:0] candidate;
            logic [PC_WIDTH-1:0] pc;
            for (int start = 0; start < BTB_START_CLASSES; start++) begin
              logic [BTB_BANK_ROW_WIDTH-1:0] window_row;
              window_row = BTB_BANK_ROW_WIDTH'(row) - BTB_BANK_ROW_WIDTH'(start << (BTB_BANK_ROW_WIDTH - BTB_START_WIDTH));
              candidate = {window[PC_WIDTH-1:15], window_row, BTB_BANK_WIDTH'(bank), 5'b0};
              if (candidate < window_base(code_low) || candidate >= code_high) continue;
              if (kh_ref_pkg::reference_btb_tag(candidate) != entry.tag
                  || planted_target.exists({entry.target, 1'b0})) continue;
              pc = candidate + 2 * entry.offset;
              if (real_kind(pc) == entry.cfi && kh_ref_pkg::instruction_length(pc) == (entry.compressed ? 2 : 4))
                bank_evidence++;
              else bank_contrary++;
            end
          end
        end
      end
    end
  endfunction

  task automatic confirm_banks();
    /*verilator no_inline_task*/
    check_bank_order();
    if (bank_evidence >= 1 && bank_contrary * 4 <= bank_evidence) banks_confirmed = 1;
    if (banks_confirmed || plant_rounds % 50 == 0)
      $display("progress: backdoor map %s: %0d trained ways name a real transfer of their kind, %0d do not",
               banks_confirmed ? "confirmed" : "not yet confirmed", bank_evidence, bank_contrary);
  endtask

  // Rows that BIST holds offline for the slice under test
  function automatic bit rows_offline(kh_safety_pkg::array_id_e array, int unsigned bank, int unsigned row);
    /*verilator no_inline_task*/
    kh_safety_pkg::maint_offline_t offline;
    offline = tb.dut.u_safety.u_bist.bist_safety_maint[array].offline;
    return offline.valid && offline.bank == bank && offline.slice == row / kh_safety_pkg::MAINT_SLICE_ROWS;
  endfunction

  function automatic bit window_offline(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    logic [BIMODAL_ROW_WIDTH-1:0] row;
    bit offline;
    row = bimodal_row(window);
    offline = rows_offline(kh_safety_pkg::ARRAY_BIMODAL, row[0], row[BIMODAL_ROW_WIDTH-1:1]);
    for (int start = 0; start < BTB_START_CLASSES; start++) begin
      logic [BTB_SET_WIDTH-1:0] set;
      set = kh_ref_pkg::reference_btb_set(window + PC_WIDTH'(BTB_START_BYTES * start), window);
      offline |= rows_offline(kh_safety_pkg::ARRAY_BTB, set[BTB_BANK_WIDTH-1:0], set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
    end
    return offline;
  endfunction

  // Plant one bogus entry of a chosen kind in a window, given the instruction starts from a known start
  function automatic void plant_in_window(logic [PC_WIDTH-1:0] window, logic [PC_WIDTH-1:0] first_start,
                                          plant_kind_e kind, bit jalr_kind = 1'b0);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] starts[$];
    int mid_starts[$];
    int at_start[$];
    int transfers[$];
    int jalrs[$];
    int way;
    // Skip a window whose rows are under test, because BIST would take the poke for a miscompare,
    // and repeated ones end in a hard fault and safe state
    if (window_offline(window)) begin
      plants_skipped_offline++;
      return;
    end
    starts_from(first_start, window + 32, starts);
    foreach (starts[i]) begin
      int position;
      if (starts[i] < window) continue;
      position = int'(starts[i] - window) / 2;
      at_start.push_back(position);
      if (kh_ref_pkg::instruction_length(starts[i]) == 4 && position < 15) mid_starts.push_back(position + 1);
      if (real_kind(starts[i]) != CFI_NONE) transfers.push_back(position);
      if (is_jalr(real_kind(starts[i]))) jalrs.push_back(position);
    end
    if (at_start.size() == 0) return;
    way = $urandom_range(BTB_WAYS - 1, 0);

    if (kind == PLANT_STRADDLE_JUMP && !(15 inside {at_start} && kh_ref_pkg::instruction_length(window + 30) == 4))
      kind = PLANT_END_INSIDE;
    if (kind inside {PLANT_END_INSIDE, PLANT_SECOND_BRANCH_INSIDE} && mid_starts.size() == 0) kind = PLANT_WRONG_KIND;
    if (kind == PLANT_WRONG_TARGET && transfers.size() == 0) kind = PLANT_WRONG_KIND;

    case (kind)
      PLANT_SECOND_BRANCH_INSIDE: begin
        int second, first;
        // The second branch starts inside an instruction, or at a 32-bit start and ends inside it
        second = mid_starts[$urandom_range(mid_starts.size() - 1, 0)];
        if ($urandom_range(1, 0)) second--;
        first = $urandom_range(second, 0);
        if (first == second) first = second > 0 ? second - 1 : second;
        plant_way(window, make_entry(window, first, CFI_BRANCH, $urandom_range(1, 0), bogus_target()), way);
        if (first != second)
          plant_way(window, make_entry(window, second, CFI_BRANCH, 1'b1, bogus_target()), (way + 1) % BTB_WAYS);
        plant_not_taken(window);
      end
      PLANT_END_INSIDE: begin
        int position;
        position = mid_starts[$urandom_range(mid_starts.size() - 1, 0)];
        // Either an entry inside an instruction, or a short entry at the start of a 32-bit one
        if ($urandom_range(1, 0)) position--;
        plant_way(window, make_entry(window, position, random_transfer(), 1'b1, bogus_target()), way);
      end
      PLANT_WRONG_KIND: begin
        int position;
        cfi_kind_e kind_now, wrong;
        position = at_start[$urandom_range(at_start.size() - 1, 0)];
        if (jalrs.size() > 0 && (jalr_kind || $urandom_range(1, 0))) position = jalrs[$urandom_range(jalrs.size() - 1, 0)];
        kind_now = real_kind(window + 2 * position);
        wrong = random_transfer();
        // At a JALR, half of the wrong kinds are another JALR kind, whose target the unit can follow
        if (is_jalr(kind_now) && (jalr_kind || $urandom_range(1, 0))) begin
          wrong = kind_now == CFI_RETURN ? cfi_kind_e'($urandom_range(1, 0) ? CFI_INDIRECT : CFI_CALL_INDIRECT) :
                  kind_now == CFI_INDIRECT ? cfi_kind_e'($urandom_range(1, 0) ? CFI_RETURN : CFI_CALL_INDIRECT) :
                  cfi_kind_e'($urandom_range(1, 0) ? CFI_RETURN : CFI_INDIRECT);
          jalr_plants++;
        end
        if (wrong == kind_now) wrong = cfi_kind_e'(wrong == CFI_RETURN ? CFI_BRANCH : wrong + 1);
        plant_way(window, make_entry(window, position, wrong,
                                     kh_ref_pkg::instruction_length(window + 2 * position) == 2,
                                     bogus_target(is_jalr(kind_now))), way, is_jalr(kind_now));
      end
      PLANT_WRONG_TARGET: begin
        int position;
        // Only a JALR follows a BTB target, so one is preferred where the window has one
        if (jalrs.size() > 0) begin
          position = jalrs[$urandom_range(jalrs.size() - 1, 0)];
          jalr_plants++;
        end else position = transfers[$urandom_range(transfers.size() - 1, 0)];
        plant_way(window, make_entry(window, position, real_kind(window + 2 * position),
                                     kh_ref_pkg::instruction_length(window + 2 * position) == 2,
                                     bogus_target(1'b1)), way, jalrs.size() > 0);
      end
      default:
      plant_way(window, make_entry(window, 15, CFI_JUMP, 1'b1, straddle_self ? window + 30 : bogus_target()), way);
    endcase
    plants[kind]++;
  endfunction

  // Another JALR kind at the next JALR that the committed path meets ahead of the back end. Each
  // round plants here again, so the last plant before the JALR is fetched decides, and a wrong
  // return target would lose to the return stack.
  function automatic void plant_at_next_jalr();
    /*verilator no_inline_task*/
    while (jalr_positions.size() > 0 && jalr_positions[0] < tb.backend.position) void'(jalr_positions.pop_front());
    if (jalr_positions.size() == 0) return;
    begin
      logic [PC_WIDTH-1:0] pc;
      pc = trace[jalr_positions[0]];
      plant_in_window(window_base(pc), pc, PLANT_WRONG_KIND, 1'b1);
    end
  endfunction

  // Plant in the windows at and after the next expected PC, again and again
  task automatic plant_events(bit straddle_only);
    /*verilator no_inline_task*/
    if (!find_banks()) begin
      fail("the BTB or bimodal banks are not where their backdoor maps place them");
      return;
    end
    // Wait for the warm-up after the init sweep, because prediction and training are off until it
    // ends and the map can only be confirmed by ways trained before the plants
    begin
      int unsigned sweep_uops;
      while (running() && !tb.dut.u_safety.bist_init_done) @(posedge clk);
      sweep_uops = committed_uops;
      $display("progress: init sweep done after %0d committed uops at cycle %0d", sweep_uops, run_cycles);
      while (running() && committed_uops < sweep_uops + PLANT_WARMUP_UOPS) @(posedge clk);
    end

    // Confirm the map before the first plant, because planted ways and their targets are left out
    // of the evidence afterwards
    for (int tries = 0; tries < PLANT_CONFIRM_TRIES && running() && !banks_confirmed; tries++) begin
      confirm_banks();
      if (!banks_confirmed) repeat (100) @(posedge clk);
    end
    $display("progress: planting starts after %0d committed uops at cycle %0d", committed_uops, run_cycles);
    while (running()) begin
      if (!banks_confirmed) confirm_banks();
      repeat ($urandom_range(400, 50)) @(posedge clk);
      if (!running()) break;
      plant_rounds++;
      if (straddle_only) begin
        foreach (straddle_windows[w]) begin
          logic [PC_WIDTH-1:0] first;
          first = (w == 0) ? straddle_windows[w] : straddle_windows[w] + 2;
          plant_in_window(straddle_windows[w], first,
                          $urandom_range(3, 0) == 0 ? PLANT_SECOND_BRANCH_INSIDE : PLANT_STRADDLE_JUMP);
        end
      end else begin
        logic [PC_WIDTH-1:0] pc;
        logic [PC_WIDTH-1:0] window;
        pc = tb.backend.expect_pc;
        window = window_base(pc);
        if (pc < code_low || pc >= code_high) continue;
        plant_in_window(window, pc, plant_kind_e'($urandom_range(PLANT_KINDS - 1, 0)));
        // The next window, from the first start at or after its base
        begin
          logic [PC_WIDTH-1:0] starts[$];
          starts_from(pc, window + 64, starts);
          foreach (starts[i]) begin
            if (starts[i] >= window + 32) begin
              plant_in_window(window + 32, starts[i], plant_kind_e'($urandom_range(PLANT_KINDS - 1, 0)));
              break;
            end
          end
        end
        plant_at_next_jalr();
      end
      if (plant_rounds % 20 == 0)
        $display("progress: %0d planting rounds, planted second-branch %0d, end-inside %0d, wrong-kind %0d, wrong-target %0d, straddle-jump %0d",
                 plant_rounds, plants[PLANT_SECOND_BRANCH_INSIDE], plants[PLANT_END_INSIDE],
                 plants[PLANT_WRONG_KIND], plants[PLANT_WRONG_TARGET], plants[PLANT_STRADDLE_JUMP]);
    end
  endtask

  // One pass of the committed path, replayed while the planting rounds fall short
  function automatic void enable_replay();
    /*verilator no_inline_task*/
    pass_trace = trace;
    replay_enabled = 1;
    passes = 1;
    foreach (trace[i]) begin
      committed_pc[trace[i]] = 1;
      if (is_jalr(real_kind(trace[i]))) pass_jalrs.push_back(i);
    end
    jalr_positions = pass_jalrs;
    $display("program: %0d JALRs on one pass of the committed path", pass_jalrs.size());
  endfunction

  function automatic void code_range_from_trace();
    /*verilator no_inline_task*/
    code_low = trace[0];
    code_high = trace[0];
    foreach (trace[i]) begin
      if (trace[i] < code_low) code_low = trace[i];
      if (trace[i] + 4 > code_high) code_high = trace[i] + 4;
    end
  endfunction

  // Programs

  // Walk of a program with calls and returns: backward branches are taken until the run has made its
  // passes, forward branches fall through, and the backward jump after the last pass ends the run
  function automatic void append_run(logic [PC_WIDTH-1:0] start, int passes);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    logic [PC_WIDTH-1:0] stack[$];
    int pass;
    pc = start;
    pass = 1;
    for (int step = 0; step < 200000; step++) begin
      uop_t decoded;
      logic [PC_WIDTH-1:0] fall_through, target;
      decoded = kh_ref_pkg::decode(pc, bits_at(pc));
      fall_through = pc + kh_ref_pkg::instruction_length(pc);
      target = pc + sext_imm(decoded.imm);
      trace.push_back(pc);
      case (decoded.cfi)
        CFI_BRANCH: begin
          if (target <= pc && pass < passes) begin
            pass++;
            pc = target;
          end else pc = fall_through;
        end
        CFI_JUMP: begin
          if (target <= pc && pass >= passes) return;
          pc = target;
        end
        CFI_CALL: begin
          stack.push_back(fall_through);
          if (stack.size() > max_depth) max_depth = stack.size();
          pc = target;
        end
        CFI_RETURN: begin
          if (stack.size() == 0) begin
            fail($sformatf("return at %h with an empty call stack in the generated program", pc));
            return;
          end
          pc = stack.pop_back();
        end
        default: pc = fall_through;
      endcase
    end
  endfunction

  function automatic logic [PC_WIDTH-1:0] fill_plain(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] limit);
    /*verilator no_inline_task*/
    while (pc < limit) pc = emit_mutable(pc, limit - pc < 4 || chance(50));
    return pc;
  endfunction

  // One-block leaf at pc: a few instructions and a return through the given link
  function automatic logic [PC_WIDTH-1:0] emit_leaf(logic [PC_WIDTH-1:0] pc, int link, int plain);
    /*verilator no_inline_task*/
    for (int i = 0; i < plain; i++) pc = emit_mutable(pc, chance(50));
    if (chance(50)) begin
      add_slot(pc, {16'h0, 3'b100, 1'b0, link[4:0], 5'b0, 2'b10}, SLOT_PLAIN);
      return pc + 2;
    end
    add_slot(pc, enc_i(0, link, 0, 0, 7'h67), SLOT_PLAIN);
    return pc + 4;
  endfunction

  function automatic logic [PC_WIDTH-1:0] emit_call(logic [PC_WIDTH-1:0] pc, logic [PC_WIDTH-1:0] target, int link);
    /*verilator no_inline_task*/
    add_slot(pc, enc_j(int'(target - pc), link), SLOT_PLAIN);
    call_sites++;
    return pc + 4;
  endfunction

  // Calls straight into one-block leaves, and chains of nested calls, in one loop
  function automatic void ras_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] main_start, pc, leaf_pc, chain[$];
    int links[2] = '{1, 5};
    main_start = CODE_BASE + 40'h4000;
    leaf_pc = CODE_BASE + 40'h6000;
    region_low = main_start;
    pc = main_start;

    // Calls to one-block leaves at several offsets, some back to back
    for (int site = 0; site < 12; site++) begin
      logic [PC_WIDTH-1:0] leaf;
      int link;
      link = links[site % 2];
      pc = fill_plain(pc, pc + 2 * $urandom_range(6, 0));
      leaf = leaf_pc + 2 * $urandom_range(12, 0);
      leaf_pc = emit_leaf(leaf, link, $urandom_range(3, 0));
      leaf_pc = window_base(leaf_pc) + 64;
      pc = emit_call(pc, leaf, link);
      if (site % 3 == 0) pc = emit_call(pc, leaf, link);
    end

    // Nested chains of depth 2 to 5, each function one block around its call
    for (int depth = 2; depth <= 5; depth++) begin
      logic [PC_WIDTH-1:0] functions[$];
      for (int level = 0; level < depth; level++) begin
        functions.push_back(leaf_pc + 2 * $urandom_range(8, 0));
        leaf_pc = window_base(functions[level]) + 64;
      end
      for (int level = 0; level < depth; level++) begin
        logic [PC_WIDTH-1:0] body;
        int link;
        link = links[(level + depth) % 2];
        body = functions[level];
        if (level == depth - 1) void'(emit_leaf(body, link, $urandom_range(2, 0)));
        else begin
          body = fill_plain(body, body + 2 * $urandom_range(3, 0));
          body = emit_call(body, functions[level+1], links[(level + 1 + depth) % 2]);
          void'(emit_leaf(body, link, $urandom_range(2, 0)));
        end
      end
      pc = fill_plain(pc, pc + 2 * $urandom_range(4, 0));
      pc = emit_call(pc, functions[0], links[depth % 2]);
    end

    // Close the loop
    pc = fill_plain(pc, pc + 4);
    add_slot(pc, enc_b(int'(main_start - pc), 0, 1, 1), SLOT_PLAIN);
    add_slot(pc + 4, enc_j(int'(main_start - (pc + 4)), 0), SLOT_PLAIN);
    region_high = leaf_pc + 64;
    code_low = region_low;
    code_high = region_high;

    trace.delete();
    append_run(main_start, RAS_ROUNDS);
    warmup_position = trace.size() * RAS_WARMUP_ROUNDS / RAS_ROUNDS;
    $display("program: %0d call sites, nested depth up to %0d, %0d rounds, warm-up of %0d rounds (trace position %0d)",
             call_sites, max_depth, RAS_ROUNDS, RAS_WARMUP_ROUNDS, warmup_position);
  endfunction

  // A 7-uop, 22-byte loop at each start offset of a window, one after the other
  function automatic void loop_offsets_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] exits[16];
    region_low = CODE_BASE + 40'h10000;
    for (int offset = 0; offset < 16; offset++) begin
      logic [PC_WIDTH-1:0] window, pc;
      int lengths[$] = '{2, 2, 2, 4, 4, 4};
      window = region_low + 40'h100 * offset;
      loop_start_pc[offset] = window + 2 * offset;
      pc = loop_start_pc[offset];
      lengths.shuffle();
      foreach (lengths[i]) pc = emit_mutable(pc, lengths[i] == 2);
      add_slot(pc, enc_b(int'(loop_start_pc[offset] - pc), 0, 1, 1), SLOT_PLAIN);
      if (pc + 4 - loop_start_pc[offset] != 22) fail("the offset loop is not 22 bytes long");
      exits[offset] = pc + 4;
      add_slot(exits[offset], enc_j(0, 0), SLOT_PLAIN);
    end
    for (int offset = 0; offset < 16; offset++) patch_jump(exits[offset], loop_start_pc[(offset + 1) % 16]);
    region_high = region_low + 40'h1000;
    code_low = region_low;
    code_high = region_high;

    trace.delete();
    for (int offset = 0; offset < 16; offset++) begin
      loop_start_position[offset] = trace.size();
      void'(append_loop(loop_start_pc[offset], LOOP_PASSES, '0));
      add_stretch($sformatf("loop7 offset=%0d", offset),
                  loop_start_position[offset] + LOOP_UOPS * (LOOP_FIRST_MEASURED - 1),
                  loop_start_position[offset] + LOOP_UOPS * (LOOP_LAST_MEASURED - 1));
    end
  endfunction

  // Windows that each end with a 32-bit instruction at halfword 15, in a loop
  function automatic void straddle_jump_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc, start;
    start = CODE_BASE + 40'h20000;
    region_low = start;
    pc = start;
    for (int w = 0; w < 8; w++) begin
      logic [PC_WIDTH-1:0] window;
      window = start + 32 * w;
      straddle_windows.push_back(window);
      pc = fill_plain(pc, window + 30);
      pc = emit_mutable(window + 30, 1'b0);
    end
    pc = fill_plain(pc, pc + 6);
    add_slot(pc, enc_b(int'(start - pc), 0, 1, 1), SLOT_PLAIN);
    add_slot(pc + 4, enc_j(int'(start - (pc + 4)), 0), SLOT_PLAIN);
    region_high = pc + 8;
    code_low = region_low;
    code_high = region_high;
    trace.delete();
    for (int round = 0; round < 3; round++) void'(append_loop(start, 300, '0));
  endfunction

  // Program of each test
  function automatic void build(string name);
    /*verilator no_inline_task*/
    warmup_position = 0;
    case (name)
      "btb_ecc_replay": begin
        tb.kernel_program();
        code_range_from_trace();
        // Replay the kernel until both flip counts are met, since a pass runs only a few thousand
        // cycles once no retirement takes the unit into safe state
        flip_replay = 1;
        enable_replay();
      end
      "btb_bogus_kernel", "throughput": begin
        tb.kernel_program();
        code_range_from_trace();
        void'($value$plusargs("kernel=%s", kernel_name));
        if (name == "btb_bogus_kernel") enable_replay();
        if (name == "throughput") begin
          warmup_position = trace.size() / 4;
          add_stretch($sformatf("kernel=%s commit_latency=%0d", kernel_name, commit_latency), warmup_position,
                      trace.size());
        end
      end
      "btb_bogus_random": begin
        tb.random_program(tb.make_mix(30, 12, 0, 70), 0, 8192);
        code_low = region_low;
        code_high = region_high;
        enable_replay();
      end
      "btb_straddle_jump": begin
        // +straddle_self aims every planted jump at halfword 15 at the straddler itself
        straddle_self = $test$plusargs("straddle_self");
        straddle_jump_program();
      end
      "ras_leaf_calls": ras_program();
      "loop7_offsets": loop_offsets_program();
      default: ;
    endcase
  endfunction

  function automatic bit running();
    /*verilator no_inline_task*/
    return rst_n && !tb.backend.done && error_count == 0;
  endfunction

  // Mid-run events of each test
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    case (name)
      "btb_bogus_kernel", "btb_bogus_random": plant_events(1'b0);
      "btb_straddle_jump": plant_events(1'b1);
      "btb_ecc_replay": flip_events();
      default: ;
    endcase
  endtask

  // Flips of one or two bits in BTB ways that hit, while the kernel runs without the scrubs of the
  // safety controller
  int unsigned ecc_flips[3];
  int unsigned ecc_cancels;
  int unsigned ecc_replays_written;

  always @(posedge clk) begin
    if (rst_n && tb.dut.u_bpu.cancel_p2 && tb.dut.u_bpu.pipeline_advance &&
        !tb.dut.u_bpu.ftq_bpu_restart_valid)
      ecc_cancels++;
    if (rst_n && tb.dut.u_bpu.valid_p2 && tb.dut.u_bpu.marked_p2 && !tb.dut.u_bpu.cancel_p2 &&
        !tb.dut.u_bpu.override_p2 && tb.dut.u_bpu.pipeline_advance && !tb.dut.u_bpu.ftq_bpu_restart_valid)
      ecc_replays_written++;
  end

  // Retirements are not what this test is about. A double flip never goes to the set that the way's
  // uncorrectable record holds, nor to the set of the way's last double flip, whose error may still
  // be unread, and a single flip never takes a way's count to WAY_LIMIT.
  logic [BTB_SET_WIDTH-1:0] double_flip_set[BTB_WAYS];
  bit double_flip_valid[BTB_WAYS];
  int unsigned ecc_flips_withheld[3];

  function automatic bit flip_keeps_way(int unsigned way, logic [BTB_SET_WIDTH-1:0] set, int unsigned bits);
    /*verilator no_inline_task*/
    kh_safety_pkg::regs_control_t control;
    control = tb.dut.u_safety.control;
    if (control.retired_ways[way]) return 1'b0;
    if (bits == 2)
      return !(double_flip_valid[way] && double_flip_set[way] == set) &&
             !(control.last_uncorrectable[way].valid && control.last_uncorrectable[way].set == set);
    return control.way_limit == '0 || int'(control.way_count[way]) + 1 < int'(control.way_limit);
  endfunction

  function automatic bit flips_short();
    /*verilator no_inline_task*/
    return ecc_flips[1] < ECC_FLIPS || ecc_flips[2] < ECC_FLIPS;
  endfunction

  task automatic flip_events();
    /*verilator no_inline_task*/
    if (!find_banks()) begin
      fail("the BTB banks are not where their backdoor map places them");
      return;
    end
    while (running() && committed_uops < PLANT_WARMUP_UOPS) @(posedge clk);
    $display("progress: flips start after %0d committed uops at cycle %0d", committed_uops, run_cycles);
    while (running()) begin
      int found_way;
      int unsigned bits;
      logic [BTB_SET_WIDTH-1:0] set;
      repeat ($urandom_range(300, 40)) @(posedge clk);
      bits = $urandom_range(2, 1);

      // Wait for a P1 way that hits and that the flip cannot retire
      found_way = -1;
      for (int tries = 0; tries < 400 && running() && found_way < 0; tries++) begin
        @(negedge clk);
        for (int way = 0; way < BTB_READ_WAYS; way++) begin
          if (found_way < 0 && tb.dut.u_bpu.u_btb.btb_bpu_ways_p1[way].hit &&
              !tb.dut.u_bpu.u_btb.btb_bpu_ways_p1[way].error &&
              flip_keeps_way(way % BTB_WAYS, tb.dut.u_bpu.u_btb.reuse_set_q[way / BTB_WAYS], bits))
            found_way = way;
        end
      end
      if (found_way < 0) begin
        ecc_flips_withheld[bits]++;
        continue;
      end

      // Flip one or two bits of that way in its bank
      set = tb.dut.u_bpu.u_btb.reuse_set_q[found_way / BTB_WAYS];
      if (bits == 2) begin
        double_flip_set[found_way % BTB_WAYS]   = set;
        double_flip_valid[found_way % BTB_WAYS] = 1'b1;
      end
      begin
        kh_ram_registry_pkg::word_t row_bits;
        int unsigned row, first;
        row = set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH];
        first = $urandom_range(BTB_CODE_WIDTH - 2, 0);
        row_bits = btb_bank[set[BTB_BANK_WIDTH-1:0]].peek(row);
        for (int flip = 0; flip < bits; flip++)
          row_bits[BTB_CODE_WIDTH * (found_way % BTB_WAYS) + first + flip] ^= 1'b1;
        btb_bank[set[BTB_BANK_WIDTH-1:0]].poke(row, row_bits);
        ecc_flips[bits]++;
        if (tb.backend.verbose)
          $display("cycle %0d: flipped %0d bits of set %0d way %0d", tb.backend.cycle, bits, set,
                   found_way % BTB_WAYS);
      end
      if ((ecc_flips[1] + ecc_flips[2]) % 20 == 0)
        $display("progress: %0d single and %0d double flips, %0d cancels, %0d replays written",
                 ecc_flips[1], ecc_flips[2], ecc_cancels, ecc_replays_written);
    end
  endtask

  function automatic real ratio(longint unsigned numerator, longint unsigned denominator);
    /*verilator no_inline_task*/
    return denominator > 0 ? real'(numerator) / real'(denominator) : 0.0;
  endfunction

  // End-of-test requirements
  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    foreach (stretches[i])
      require(stretches[i].ended, $sformatf("the measured stretch %s reached its end", stretches[i].label));
    case (name)
      "btb_bogus_kernel", "btb_bogus_random", "btb_straddle_jump": begin
        int unsigned total;
        total = 0;
        foreach (plants[kind]) total += plants[kind];
        require(banks_confirmed, "the BTB backdoor map was confirmed by ways the design trained");
        require(total >= 20, $sformatf("at least 20 bogus entries planted (%0d)", total));
        if (name != "btb_straddle_jump")
          require(plant_rounds >= PLANT_ROUNDS, $sformatf("at least %0d planting rounds (%0d in %0d passes)",
                                                          PLANT_ROUNDS, plant_rounds, passes));
        if (name != "btb_straddle_jump")
          require(planted_taken_followed > 0, $sformatf(
                  "a planted target was followed by a JALR predicted taken at least once (%0d wrong targets or JALR kinds planted at JALRs)",
                  jalr_plants));
        if (name == "btb_straddle_jump") begin
          require(plants[PLANT_STRADDLE_JUMP] >= 20, "at least 20 two-byte jumps planted at halfword 15");
          require(straddle_jumps_seen > 0, "the 32-bit instructions at halfword 15 were delivered");
        end else begin
          for (int kind = 0; kind < PLANT_STRADDLE_JUMP; kind++) begin
            plant_kind_e kind_value = plant_kind_e'(kind);
            require(plants[kind] > 0, $sformatf("a bogus entry of kind %s planted", kind_value.name()));
          end
        end
      end
      "btb_ecc_replay": begin
        $display("progress: %0d single and %0d double flips, %0d cancels, %0d replays written",
                 ecc_flips[1], ecc_flips[2], ecc_cancels, ecc_replays_written);
        $display("progress: %0d single and %0d double flips withheld for want of a hit way they cannot retire",
                 ecc_flips_withheld[1], ecc_flips_withheld[2]);
        require(!tb.dut.u_safety.ifu_sm_safe_state, "the unit stayed out of safe state");
        require(tb.dut.u_safety.control.retired_ways == '0, "no BTB way retired");
        require(ecc_flips[1] >= ECC_FLIPS, $sformatf("at least %0d single-bit flips in hit ways", ECC_FLIPS));
        require(ecc_flips[2] >= ECC_FLIPS, $sformatf("at least %0d double-bit flips in hit ways", ECC_FLIPS));
        require(ecc_cancels > 0, "blocks cancelled for a BTB error");
        require(ecc_replays_written > 0, "replayed blocks written into the FTQ");
      end
      "ras_leaf_calls": begin
        require(warm_seen, "the warm-up ended");
        warm_returns_committed = cfi_count[CFI_RETURN] - returns_at_warmup;
        require(warm_returns_committed > 100, "returns committed after the warm-up");
        require(warm_mispredicts_by_kind[CFI_RETURN] == 0,
                $sformatf("no return mispredicted after the warm-up (%0d of %0d returns mispredicted)",
                          warm_mispredicts_by_kind[CFI_RETURN], warm_returns_committed));
      end
      default: ;
    endcase
  endfunction

  // Rises of the FTQ's training counters between two readings
  function automatic void print_training(string label, string span, training_counters_t first,
                                         training_counters_t last);
    /*verilator no_inline_task*/
    $display("training counters: %s span=%s btb_drop=%0d bimodal_drop=%0d tage_drop=%0d/%0d/%0d/%0d itc_drop=%0d btb_force=%0d",
             label, span, PERF_COUNTER_WIDTH'(last.btb_drop - first.btb_drop),
             PERF_COUNTER_WIDTH'(last.bimodal_drop - first.bimodal_drop),
             PERF_COUNTER_WIDTH'(last.tage_drop[0] - first.tage_drop[0]),
             PERF_COUNTER_WIDTH'(last.tage_drop[1] - first.tage_drop[1]),
             PERF_COUNTER_WIDTH'(last.tage_drop[2] - first.tage_drop[2]),
             PERF_COUNTER_WIDTH'(last.tage_drop[3] - first.tage_drop[3]),
             PERF_COUNTER_WIDTH'(last.itc_drop - first.itc_drop),
             PERF_COUNTER_WIDTH'(last.btb_force - first.btb_force));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    foreach (stretches[i]) begin
      longint unsigned uops, cycles;
      int unsigned decode_delta, cache_delta;
      if (!stretches[i].ended) begin
        $display("measure: %s not reached", stretches[i].label);
        continue;
      end
      uops = stretches[i].stop.uops - stretches[i].start.uops;
      cycles = stretches[i].stop.cycles - stretches[i].start.cycles;
      decode_delta = stretches[i].stop.decode_count - stretches[i].start.decode_count;
      cache_delta = stretches[i].stop.cache_count - stretches[i].start.cache_count;
      $display("measure: %s positions=%0d..%0d uops=%0d cycles=%0d upc=%.3f decode=%0d cache=%0d share=%.3f",
               stretches[i].label, stretches[i].first, stretches[i].last, uops, cycles, ratio(uops, cycles),
               decode_delta, cache_delta, ratio(cache_delta, decode_delta + cache_delta));
      tb.cycle_probe.print_classes(stretches[i].label, stretches[i].start.cycles, stretches[i].stop.cycles);
    end
    if (warmup_position > 0)
      $display("mispredicts after the warm-up: branch %0d, jump %0d, call %0d, indirect %0d, indirect call %0d, return %0d, none %0d",
               warm_mispredicts_by_kind[CFI_BRANCH], warm_mispredicts_by_kind[CFI_JUMP], warm_mispredicts_by_kind[CFI_CALL],
               warm_mispredicts_by_kind[CFI_INDIRECT], warm_mispredicts_by_kind[CFI_CALL_INDIRECT],
               warm_mispredicts_by_kind[CFI_RETURN], warm_mispredicts_by_kind[CFI_NONE]);
    if (warm_returns_committed > 0)
      $display("returns after the warm-up: %0d committed, %0d mispredicted", warm_returns_committed,
               warm_mispredicts_by_kind[CFI_RETURN]);
    if (plant_rounds > 0 || btb_bank.size() > 0)
      $display("planted: %0d rounds in %0d passes of the trace, second-branch %0d, end-inside %0d, wrong-kind %0d, wrong-target %0d, at JALRs %0d, straddle-jump %0d, planted targets followed by JALRs %0d, windows skipped in offline rows %0d",
               plant_rounds, replay_enabled ? passes : 1, plants[PLANT_SECOND_BRANCH_INSIDE], plants[PLANT_END_INSIDE], plants[PLANT_WRONG_KIND],
               plants[PLANT_WRONG_TARGET], jalr_plants, plants[PLANT_STRADDLE_JUMP], planted_taken_followed,
               plants_skipped_offline);
    if (stretches.size() > 0) begin
      training_counters_t now;
      training_counters_t at_reset;
      now = read_training();
      at_reset.btb_drop = '0;
      at_reset.bimodal_drop = '0;
      foreach (at_reset.tage_drop[table_index]) at_reset.tage_drop[table_index] = '0;
      at_reset.itc_drop = '0;
      at_reset.btb_force = '0;
      foreach (stretches[i]) begin
        if (stretches[i].ended) print_training(stretches[i].label, "measured", stretches[i].start.training,
                                               stretches[i].stop.training);
      end
      print_training(stretches[0].label, "run", at_reset, now);
    end
  endfunction

endmodule
