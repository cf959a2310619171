// Training in short loops

module kh_train_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] LOOP_BASE = 40'h00_8005_0000;
  localparam int unsigned ROUNDS = 300;
  localparam int unsigned TAIL_LENGTH = 160;
  localparam int unsigned PROLOGUE_LENGTH = 7000;
  localparam logic [PC_WIDTH-1:0] PROLOGUE_BASE = LOOP_BASE + 40'h1000;
  localparam int unsigned SITES = 2;
  localparam int unsigned TARGETS = 2;

  // One committed branch or indirect jump, with the history at its block's start
  typedef struct {
    bit                  indirect;
    logic [PC_WIDTH-1:0] start_pc;
    ghist_t              history;
    bit                  taken;
    logic [PC_WIDTH-1:0] target;
  } outcome_t;

  outcome_t outcomes[$];
  logic [PC_WIDTH-1:0] branch_pc[SITES];
  logic [PC_WIDTH-1:0] jump_pc[SITES];
  logic [PC_WIDTH-1:0] indirect_pc;
  logic [PC_WIDTH-1:0] target_pc[TARGETS];
  logic [PC_WIDTH-1:0] exit_pc;
  logic [PC_WIDTH-1:0] prologue_jump;
  int loop_position;
  int planted_position;
  bit active;

  // Expected arrays, all zero at the start
  bimodal_counter_t expected_bimodal[int][BRANCH_SLOTS];
  tage_slot_data_t expected_tage[TAGE_TABLES][int][BRANCH_SLOTS];
  itc_data_t expected_itc[int];

  int unsigned checked_bimodal;
  int unsigned checked_tage;
  int unsigned allocated_tage;
  int unsigned checked_itc;
  int unsigned mismatches;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name == "train_short_loop";
  endfunction

  function automatic bit is_cold_test(string name);
    /*verilator no_inline_task*/
    return name == "train_btb_cold_loop";
  endfunction

  // Outcome patterns of periods 4 and 3, and the indirect target of period 3
  function automatic bit outcome(int site, int round);
    /*verilator no_inline_task*/
    return site == 0 ? (round % 4 != 3) : (round % 3 == 1);
  endfunction

  function automatic int selection(int round);
    /*verilator no_inline_task*/
    return round % 3 == 2 ? 1 : 0;
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name) && !is_cold_test(name)) return 0;
    l1i_max_latency = 2;
    l1i_ready_percent = 100;
    itlb_max_latency = 1;
    itlb_ready_percent = 100;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 4;
    commit_latency = 6;
    return 1;
  endfunction

  // Program: a straight prologue that outlasts the init sweep of the arrays, two branch windows, each a branch over one instruction and a jump, an indirect jump
  // to one of two targets that jump back, and a straight tail that the last round leaves to
  function automatic void loop_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    region_low = LOOP_BASE;
    indirect_pc = LOOP_BASE + 40'h080;
    for (int site = 0; site < SITES; site++) begin
      branch_pc[site] = LOOP_BASE + 40'h40 * site;
      jump_pc[site] = branch_pc[site] + 8;
    end
    for (int k = 0; k < TARGETS; k++) target_pc[k] = LOOP_BASE + 40'h0c0 + 40'h40 * k;
    exit_pc = LOOP_BASE + 40'h200;

    pc = PROLOGUE_BASE;
    for (int i = 0; i < PROLOGUE_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    prologue_jump = pc;
    add_slot(pc, enc_j(int'(branch_pc[0] - pc), 0), SLOT_PLAIN);

    for (int site = 0; site < SITES; site++) begin
      pc = branch_pc[site];
      add_slot(pc, enc_b(8, 11 + 2 * site, 10 + 2 * site, 0), SLOT_PLAIN);
      void'(emit_mutable(pc + 4, 1'b0));
      add_slot(jump_pc[site], enc_j(int'((site == SITES - 1 ? indirect_pc : branch_pc[site+1]) - jump_pc[site]), 0),
               SLOT_PLAIN);
    end
    add_slot(indirect_pc, enc_i(0, 6, 0, 0, 7'h67), SLOT_PLAIN);
    for (int k = 0; k < TARGETS; k++) begin
      pc = emit_mutable(target_pc[k], 1'b0);
      add_slot(pc, enc_j(int'(branch_pc[0] - pc), 0), SLOT_PLAIN);
    end
    pc = exit_pc;
    for (int i = 0; i < TAIL_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(0, 0), SLOT_PLAIN);
    region_high = prologue_jump + 40'h40;
  endfunction

  // Committed path, with every branch and indirect outcome and the history its block starts with.
  // Every branch is planted in the BTB, so each shifts its outcome into the history.
  function automatic void loop_walk();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    ghist_t history;
    trace.delete();
    outcomes.delete();
    history = '0;
    for (pc = PROLOGUE_BASE; pc <= prologue_jump; pc += 4) trace.push_back(pc);
    loop_position = trace.size();
    for (int round = 0; round < ROUNDS; round++) begin
      for (int site = 0; site < SITES; site++) begin
        outcome_t entry;
        bit taken;
        taken = outcome(site, round);
        entry = '{0, branch_pc[site], history, taken, '0};
        outcomes.push_back(entry);
        history = {history[GHIST_LENGTH-2:0], taken};
        trace.push_back(branch_pc[site]);
        if (!taken) trace.push_back(branch_pc[site] + 4);
        trace.push_back(jump_pc[site]);
      end
      begin
        outcome_t entry;
        logic [PC_WIDTH-1:0] next;
        next = round == ROUNDS - 1 ? exit_pc : target_pc[selection(round)];
        entry = '{1, indirect_pc, history, 1'b1, next};
        outcomes.push_back(entry);
        trace.push_back(indirect_pc);
        if (round != ROUNDS - 1) begin
          trace.push_back(next);
          trace.push_back(next + 4);
        end
      end
    end
    pc = exit_pc;
    for (int i = 0; i < TAIL_LENGTH; i++) begin
      trace.push_back(pc);
      pc += 4;
    end
    $display("program: %0d rounds, %0d branch and indirect outcomes, trace of %0d", ROUNDS, outcomes.size(),
             trace.size());
  endfunction

  // Apply every committed outcome in order, as the prediction document's training rules give
  function automatic void run_model();
    /*verilator no_inline_task*/
    foreach (outcomes[i]) begin
      outcome_t entry;
      entry = outcomes[i];
      if (entry.indirect) begin
        int index;
        itc_data_t written;
        index = int'(itc_index(entry.start_pc, entry.history));
        written = '{1'b1, itc_tag(entry.start_pc), entry.target[PC_WIDTH-1:1]};
        expected_itc[index] = written;
      end else begin
        int row;
        int index[TAGE_TABLES];
        logic [TAGE_TAG_WIDTH-1:0] tag[TAGE_TABLES];
        int provider, alternate;
        bit provider_taken, alternate_taken, unsure, predicted, allocated;
        row = int'(bimodal_row(entry.start_pc));
        if (!expected_bimodal.exists(row)) expected_bimodal[row] = '{default: '0};
        provider = 0;
        alternate = 0;
        provider_taken = expected_bimodal[row][0][1];
        alternate_taken = provider_taken;
        unsure = 0;
        for (int t = 0; t < TAGE_TABLES; t++) begin
          index[t] = int'(tage_index(entry.start_pc, entry.history, t));
          tag[t] = tage_tag(entry.start_pc, entry.history, t);
          if (!expected_tage[t].exists(index[t])) expected_tage[t][index[t]] = '{default: '0};
          if (expected_tage[t][index[t]][0].valid && expected_tage[t][index[t]][0].tag == tag[t]) begin
            tage_slot_data_t hit;
            hit = expected_tage[t][index[t]][0];
            alternate = provider;
            alternate_taken = provider_taken;
            provider = t + 1;
            provider_taken = hit.counter[2];
            unsure = (hit.counter == 3 || hit.counter == 4) && !hit.useful;
          end
        end
        predicted = unsure ? alternate_taken : provider_taken;

        // Bimodal counter when it decided or was the alternate used
        if (provider == 0 || (alternate == 0 && unsure)) begin
          if (entry.taken && expected_bimodal[row][0] != 3) expected_bimodal[row][0]++;
          if (!entry.taken && expected_bimodal[row][0] != 0) expected_bimodal[row][0]--;
        end

        // Provider counter and useful bit
        if (provider != 0) begin
          tage_slot_data_t trained;
          trained = expected_tage[provider-1][index[provider-1]][0];
          if (entry.taken && trained.counter != 7) trained.counter++;
          if (!entry.taken && trained.counter != 0) trained.counter--;
          if (provider_taken != alternate_taken) trained.useful = provider_taken == entry.taken;
          expected_tage[provider-1][index[provider-1]][0] = trained;
        end

        // Allocation above the provider on a wrong direction, or aging when none is free
        if (predicted != entry.taken) begin
          allocated = 0;
          for (int t = provider; t < TAGE_TABLES && !allocated; t++) begin
            if (!expected_tage[t][index[t]][0].useful) begin
              expected_tage[t][index[t]][0] = '{1'b1, tag[t], entry.taken ? 3'd4 : 3'd3, 1'b0};
              allocated = 1;
            end
          end
          if (!allocated) for (int t = provider; t < TAGE_TABLES; t++) expected_tage[t][index[t]][0].useful = 1'b0;
        end
      end
    end
  endfunction

  // Cold BTB loop: four taken transfers in the first half of one 32-byte window, three compressed
  // jumps over a compressed slot and a branch, so every block that reads them starts in that half or
  // in the window before and all four fall in one BTB set of four ways. The next transfer is
  // predicted before the last one is committed and trained, so the transfers of the first round are
  // trained on rows read before any of them was written. With +cold_windows the loop head lies two
  // instructions before that window, and the head block reads the set as its second window. A block
  // that hits nothing ends at its window end, so the first round still trains every transfer from a
  // block that starts in the transfer's own window.
  // With +cold_set_b the head lies in the window before and the branch at the window base falls
  // through until the last round, when the head block already ends at the jump after it through
  // set B. That round's redirect then trains the branch through the second window of its block.
  localparam logic [PC_WIDTH-1:0] COLD_BASE = 40'h00_8006_0000;
  localparam int unsigned COLD_ROUNDS = 2;
  localparam int unsigned COLD_TRANSFERS = 4;
  localparam int unsigned SET_B_ROUNDS = 3;
  localparam int unsigned SET_B_TRANSFERS = 3;

  typedef struct {
    logic [PC_WIDTH-1:0] pc;
    cfi_kind_e           cfi;
    bit                  compressed;
    logic [PC_WIDTH-1:0] target;
  } transfer_t;

  transfer_t cold_transfers[COLD_TRANSFERS];
  logic [PC_WIDTH-1:0] cold_exit;
  logic [PC_WIDTH-1:0] cold_head;
  int cold_lead;
  logic [BTB_SET_WIDTH-1:0] cold_set;
  bit cold_active;
  int cold_ready_position;
  longint unsigned first_write_cycle;
  int first_write_position;
  int unsigned cold_writes;
  bit [COLD_TRANSFERS-1:0] cold_held;
  int unsigned cold_losses;
  bit cold_set_b;
  int cold_count;
  int cold_rounds;
  int unsigned set_b_writes;

  // Program: a straight prologue that outlasts the init sweep, then the loop head, three jumps over
  // one instruction each and a backward branch to the head, and a straight tail from the slot after
  // the branch
  function automatic void cold_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    logic [PC_WIDTH-1:0] first;
    region_low = COLD_BASE;
    cold_set_b = $test$plusargs("cold_set_b");
    if (cold_set_b) begin
      set_b_program();
      return;
    end
    cold_count = COLD_TRANSFERS;
    cold_rounds = COLD_ROUNDS;
    cold_lead = $test$plusargs("cold_windows") ? 2 : 0;
    cold_head = COLD_BASE + (cold_lead > 0 ? 40'h18 : 40'h0);
    first = cold_head + PC_WIDTH'(4 * cold_lead);
    cold_set = kh_ref_pkg::reference_btb_set(first, first);
    for (int k = 0; k < COLD_TRANSFERS; k++) begin
      cold_transfers[k].pc = first + 40'h4 * k;
      cold_transfers[k].cfi = k == COLD_TRANSFERS - 1 ? CFI_BRANCH : CFI_JUMP;
      cold_transfers[k].compressed = k != COLD_TRANSFERS - 1;
      cold_transfers[k].target = k == COLD_TRANSFERS - 1 ? cold_head : cold_transfers[k].pc + 4;
    end
    cold_exit = cold_transfers[COLD_TRANSFERS-1].pc + 4;

    pc = COLD_BASE + 40'h1000;
    for (int i = 0; i < PROLOGUE_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    prologue_jump = pc;
    add_slot(pc, enc_j(int'(cold_head - pc), 0), SLOT_PLAIN);

    // Lay out the head, the jumps, their skipped slots and the branch
    for (int i = 0; i < cold_lead; i++) void'(emit_mutable(cold_head + PC_WIDTH'(4 * i), 1'b0));
    for (int k = 0; k < COLD_TRANSFERS - 1; k++) begin
      add_slot(cold_transfers[k].pc, {16'h0, enc_cj(4)}, SLOT_PLAIN);
      void'(emit_mutable(cold_transfers[k].pc + 2, 1'b1));
    end
    add_slot(cold_transfers[COLD_TRANSFERS-1].pc,
             enc_b(int'(cold_head - cold_transfers[COLD_TRANSFERS-1].pc), 11, 10, 0), SLOT_PLAIN);

    pc = cold_exit;
    for (int i = 0; i < TAIL_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(0, 0), SLOT_PLAIN);
    region_high = prologue_jump + 40'h40;
  endfunction

  // Set B program: the head and a filler in the window before, then a branch over one instruction,
  // a compressed jump over a compressed slot and a backward branch to the head
  function automatic void set_b_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    logic [PC_WIDTH-1:0] first;
    cold_count = SET_B_TRANSFERS;
    cold_rounds = SET_B_ROUNDS;
    cold_lead = 2;
    cold_head = COLD_BASE + 40'h18;
    first = cold_head + PC_WIDTH'(4 * cold_lead);
    cold_set = kh_ref_pkg::reference_btb_set(first, first);
    cold_transfers[0] = '{first, CFI_BRANCH, 1'b0, first + 40'h8};
    cold_transfers[1] = '{first + 40'h8, CFI_JUMP, 1'b1, first + 40'hc};
    cold_transfers[2] = '{first + 40'hc, CFI_BRANCH, 1'b0, cold_head};
    cold_exit = first + 40'h10;

    pc = COLD_BASE + 40'h1000;
    for (int i = 0; i < PROLOGUE_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    prologue_jump = pc;
    add_slot(pc, enc_j(int'(cold_head - pc), 0), SLOT_PLAIN);

    // Lay out the head, the branches, the jump and the skipped slots
    for (int i = 0; i < cold_lead; i++) void'(emit_mutable(cold_head + PC_WIDTH'(4 * i), 1'b0));
    add_slot(cold_transfers[0].pc, enc_b(8, 11, 10, 0), SLOT_PLAIN);
    void'(emit_mutable(cold_transfers[0].pc + 4, 1'b0));
    add_slot(cold_transfers[1].pc, {16'h0, enc_cj(4)}, SLOT_PLAIN);
    void'(emit_mutable(cold_transfers[1].pc + 2, 1'b1));
    add_slot(cold_transfers[2].pc, enc_b(int'(cold_head - cold_transfers[2].pc), 11, 10, 0), SLOT_PLAIN);

    pc = cold_exit;
    for (int i = 0; i < TAIL_LENGTH; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(0, 0), SLOT_PLAIN);
    region_high = prologue_jump + 40'h40;
  endfunction

  function automatic void cold_walk();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    trace.delete();
    for (pc = COLD_BASE + 40'h1000; pc <= prologue_jump; pc += 4) trace.push_back(pc);
    loop_position = trace.size();
    for (int round = 0; round < cold_rounds; round++) begin
      for (int i = 0; i < cold_lead; i++) trace.push_back(cold_head + PC_WIDTH'(4 * i));
      for (int k = 0; k < cold_count; k++) begin
        trace.push_back(cold_transfers[k].pc);

        // Take the set B program's first branch only in the last round
        if (cold_set_b && k == 0 && round != cold_rounds - 1) trace.push_back(cold_transfers[k].pc + 4);
      end
    end
    pc = cold_exit;
    for (int i = 0; i < TAIL_LENGTH; i++) begin
      trace.push_back(pc);
      pc += 4;
    end
    $display("program: %0d rounds of %0d transfers in BTB set %0d, trace of %0d", cold_rounds, cold_count,
             cold_set, trace.size());
  endfunction

  function automatic bit holds(const ref btb_entry_t ways[BTB_WAYS], transfer_t transfer, output int holders);
    /*verilator no_inline_task*/
    holders = 0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      if (ways[way].valid && ways[way].tag == kh_ref_pkg::reference_btb_tag(transfer.pc)
          && ways[way].offset == transfer.pc[WINDOW_OFFSET_WIDTH-1:1] && ways[way].cfi == transfer.cfi
          && ways[way].compressed == transfer.compressed && ways[way].target == transfer.target[BTB_TARGET_WIDTH:1])
        holders++;
    end
    return holders > 0;
  endfunction

  // Follow every BTB write to the loop's set. The set has a way for each transfer, so a row
  // written without a transfer that an earlier row held has lost its allocation.
  always @(posedge clk) begin
    if (cold_active && rst_n && tb.dut.u_ftq.ftq_bpu_btb_update_valid && tb.dut.u_ftq.bpu_ftq_btb_update_ready
        && tb.dut.u_ftq.ftq_bpu_btb_update.set == cold_set) begin
      btb_entry_t ways[BTB_WAYS];
      if (cold_writes == 0) begin
        first_write_cycle = run_cycles;
        first_write_position = tb.backend.committed_position;
        $display("progress: first BTB write to set %0d at cycle %0d, trace position %0d", cold_set,
                 run_cycles, first_write_position);
      end
      cold_writes++;
      for (int way = 0; way < BTB_WAYS; way++) ways[way] = tb.dut.u_ftq.ftq_bpu_btb_update.ways[way];
      for (int k = 0; k < cold_count; k++) begin
        int holders;
        if (holds(ways, cold_transfers[k], holders)) begin
          cold_held[k] = 1'b1;
        end else if (cold_held[k]) begin
          cold_losses++;
          cold_held[k] = 1'b0;
          $display("progress: BTB write %0d to set %0d at cycle %0d drops the %s at %h", cold_writes,
                   cold_set, run_cycles, cold_transfers[k].cfi.name(), cold_transfers[k].pc);
        end
      end
    end
  end

  // Count the writes to the set that a training formed through the second window of its block
  always @(posedge clk) begin
    if (cold_active && rst_n && tb.dut.u_ftq.u_train.u_btb.btb_write && tb.dut.u_ftq.u_train.u_btb.btb_window_q
        && tb.dut.u_ftq.u_train.u_btb.btb_update.set == cold_set) begin
      set_b_writes++;
      $display("progress: BTB training through set B writes set %0d at cycle %0d for %h", cold_set, run_cycles,
               tb.dut.u_ftq.u_train.u_btb.btb_event_pc_q);
    end
  end

  // Read the set by backdoor: bank on set bits 1:0, row on set bits 9:2, ways of 64-bit codes
  // whose low 57 bits hold the entry
  function automatic bit read_set(int unsigned set, output btb_entry_t ways[BTB_WAYS]);
    /*verilator no_inline_task*/
    kh_ram_registry_pkg::ram_handle ram;
    kh_ram_registry_pkg::word_t word;
    ram = kh_ram_registry_pkg::lookup($sformatf("tb.dut.u_bpu.u_btb.g_bank[%0d].u_ram", set % BTB_BANKS));
    if (ram == null) return 0;
    word = ram.peek(set / BTB_BANKS);
    for (int way = 0; way < BTB_WAYS; way++) ways[way] = btb_entry_t'(word[BTB_CODE_WIDTH*way+:57]);
    return 1;
  endfunction

  function automatic void cold_checks();
    /*verilator no_inline_task*/
    btb_entry_t ways[BTB_WAYS];
    int unsigned found;
    bit drained;
    drained = !tb.dut.u_ftq.ftq_bpu_btb_update_valid;
    require(read_set(cold_set, ways), "the BTB bank of the loop's set is in the RAM registry");
    found = 0;
    for (int k = 0; k < cold_count; k++) begin
      int holders;
      void'(holds(ways, cold_transfers[k], holders));
      $display("train: %s at %h to %h: %0d ways of set %0d hold it", cold_transfers[k].cfi.name(),
               cold_transfers[k].pc, cold_transfers[k].target, holders, cold_set);
      if (holders == 1) found++;
    end
    for (int way = 0; way < BTB_WAYS; way++)
      $display("train: set %0d way %0d: valid %0d tag %h offset %0d kind %s target %h", cold_set, way,
               ways[way].valid, ways[way].tag, ways[way].offset, ways[way].cfi.name(), ways[way].target);
    $display("train: %0d BTB writes to the loop's set, %0d of them dropped a transfer, %0d BTB writes dropped on a full queue",
             cold_writes, cold_losses, tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count);
    require(cold_ready_position > 0 && cold_ready_position < loop_position,
            $sformatf("the init sweep was done before the loop started (trace position %0d, loop at %0d)",
                      cold_ready_position, loop_position));
    if (cold_set_b) begin
      require(set_b_writes > 0, "a training through the second window of its block wrote the loop's set");
    end else begin
      require(cold_writes > 0 && first_write_position >= loop_position + cold_lead + 2,
              $sformatf("two transfers of the loop committed before the first BTB write to its set (write at trace position %0d, loop at %0d)",
                        first_write_position, loop_position));
    end
    require(drained, "the BTB training queue drained before the set was read");
    require(cold_losses == 0, $sformatf("no BTB write to the loop's set dropped a transfer (%0d did)", cold_losses));
    require(found == cold_count,
            $sformatf("every taken transfer of the loop is held by exactly one way (%0d of %0d)", found,
                      cold_count));
  endfunction

  function automatic void build(string name);
    /*verilator no_inline_task*/
    if (is_cold_test(name)) begin
      cold_active = 1;
      cold_program();
      cold_walk();
    end
    if (!is_test(name)) return;
    active = 1;
    loop_program();
    loop_walk();
    run_model();
  endfunction

  // Clear every predictor array and plant the loop's transfers in the BTB before the first lookup
  // Plant the way in its window's set for every start half, so that any block reading the
  // window meets it
  function automatic void plant_way(logic [PC_WIDTH-1:0] pc, cfi_kind_e cfi, logic [PC_WIDTH-1:0] target, int way);
    /*verilator no_inline_task*/
    btb_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.offset = pc[WINDOW_OFFSET_WIDTH-1:1];
    entry.cfi = cfi;
    entry.tag = kh_ref_pkg::reference_btb_tag(pc);
    entry.target = target[BTB_TARGET_WIDTH:1];
    for (int start = 0; start < BTB_START_CLASSES; start++) begin
      logic [BTB_SET_WIDTH-1:0] set;
      logic [BTB_ROW_WIDTH-1:0] row;
      set = kh_ref_pkg::reference_btb_set(window_base(pc) + PC_WIDTH'(BTB_START_BYTES * start), pc);
      case (set % 4)
        0: row = tb.dut.u_bpu.u_btb.g_bank[0].u_ram.peek(set / 4);
        1: row = tb.dut.u_bpu.u_btb.g_bank[1].u_ram.peek(set / 4);
        2: row = tb.dut.u_bpu.u_btb.g_bank[2].u_ram.peek(set / 4);
        default: row = tb.dut.u_bpu.u_btb.g_bank[3].u_ram.peek(set / 4);
      endcase
      row[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH] = kh_ecc_pkg::secded_encode(entry);
      case (set % 4)
        0: tb.dut.u_bpu.u_btb.g_bank[0].u_ram.poke(set / 4, row);
        1: tb.dut.u_bpu.u_btb.g_bank[1].u_ram.poke(set / 4, row);
        2: tb.dut.u_bpu.u_btb.g_bank[2].u_ram.poke(set / 4, row);
        default: tb.dut.u_bpu.u_btb.g_bank[3].u_ram.poke(set / 4, row);
      endcase
    end
  endfunction

  function automatic void plant_loop();
    /*verilator no_inline_task*/
    for (int site = 0; site < SITES; site++) begin
      plant_way(branch_pc[site], CFI_BRANCH, branch_pc[site] + 8, 0);
      plant_way(jump_pc[site], CFI_JUMP, site == SITES - 1 ? indirect_pc : branch_pc[site+1], 1);
    end
    plant_way(indirect_pc, CFI_INDIRECT, '0, 0);
    for (int k = 0; k < TARGETS; k++) plant_way(target_pc[k] + 4, CFI_JUMP, branch_pc[0], 0);
  endfunction

  // Stop periodic BIST, whose slices clear rows and drop the training writes to them, and plant
  // the BTB once the init sweep has left every array zero
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (is_cold_test(name)) begin
      tb.apb.write(12'h018, '0);
      while (!tb.dut.u_safety.bist_init_done) @(posedge clk);
      cold_ready_position = tb.backend.committed_position;
      $display("progress: periodic BIST off, init sweep done at trace position %0d, loop at %0d",
               cold_ready_position, loop_position);
    end
    if (!is_test(name)) return;
    tb.apb.write(12'h018, '0);
    while (!tb.dut.u_safety.bist_init_done) @(posedge clk);
    plant_loop();
    planted_position = tb.backend.committed_position;
    $display("progress: periodic BIST off, init sweep done, %0d loop transfers planted in the BTB at trace position %0d",
             2 * SITES + 1 + TARGETS, planted_position);
  endtask

  // Read the arrays by backdoor
  function automatic logic [5:0] bimodal_word(int row);
    /*verilator no_inline_task*/
    return row % 2 == 0 ? tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.peek(row / 2) :
                          tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram.peek(row / 2);
  endfunction

  function automatic logic [31:0] tage_word(int t, int index);
    /*verilator no_inline_task*/
    case (t * 2 + index % 2)
      0: return tb.dut.u_bpu.u_tage.g_table[0].g_bank[0].u_ram.peek(index / 2);
      1: return tb.dut.u_bpu.u_tage.g_table[0].g_bank[1].u_ram.peek(index / 2);
      2: return tb.dut.u_bpu.u_tage.g_table[1].g_bank[0].u_ram.peek(index / 2);
      3: return tb.dut.u_bpu.u_tage.g_table[1].g_bank[1].u_ram.peek(index / 2);
      4: return tb.dut.u_bpu.u_tage.g_table[2].g_bank[0].u_ram.peek(index / 2);
      5: return tb.dut.u_bpu.u_tage.g_table[2].g_bank[1].u_ram.peek(index / 2);
      6: return tb.dut.u_bpu.u_tage.g_table[3].g_bank[0].u_ram.peek(index / 2);
      default: return tb.dut.u_bpu.u_tage.g_table[3].g_bank[1].u_ram.peek(index / 2);
    endcase
  endfunction

  function automatic logic [48:0] itc_word(int index);
    /*verilator no_inline_task*/
    return index % 2 == 0 ? tb.dut.u_bpu.u_itc.g_bank[0].u_ram.peek(index / 2) :
                            tb.dut.u_bpu.u_itc.g_bank[1].u_ram.peek(index / 2);
  endfunction

  function automatic void mismatch(string what);
    /*verilator no_inline_task*/
    mismatches++;
    if (mismatches <= 20) $display("train: mismatch: %s", what);
  endfunction

  // Compare every row the model touched, once the tail has let training drain
  function automatic void compare_arrays();
    /*verilator no_inline_task*/
    foreach (expected_bimodal[row]) begin
      logic [5:0] word;
      word = bimodal_word(row);
      for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
        bimodal_slot_t stored;
        stored = word[3*slot+:3];
        checked_bimodal++;
        if (stored.counter !== expected_bimodal[row][slot]
            || stored.parity !== kh_ref_pkg::even_parity(stored.counter))
          mismatch($sformatf("bimodal row %0d slot %0d holds %b, expected counter %0d", row, slot, stored,
                             expected_bimodal[row][slot]));
      end
    end
    for (int t = 0; t < TAGE_TABLES; t++) begin
      foreach (expected_tage[t][index]) begin
        logic [31:0] word;
        word = tage_word(t, index);
        for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
          tage_slot_t stored;
          stored = word[16*slot+:16];
          checked_tage++;
          if (expected_tage[t][index][slot].valid) allocated_tage++;
          if (stored.data !== expected_tage[t][index][slot]
              || stored.parity !== kh_ref_pkg::even_parity(stored.data))
            mismatch($sformatf("tagged table %0d row %0d slot %0d holds %h, expected %h", t + 1, index, slot,
                               stored, expected_tage[t][index][slot]));
        end
      end
    end
    foreach (expected_itc[index]) begin
      itc_entry_t stored;
      stored = itc_word(index);
      checked_itc++;
      if (stored.data !== expected_itc[index]
          || stored.parity !== kh_ref_pkg::even_parity(stored.data))
        mismatch($sformatf("ITC entry %0d holds %h, expected %h", index, stored, expected_itc[index]));
    end
  endfunction

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    bit drained;
    int unsigned drops, evictions;
    if (is_cold_test(name)) cold_checks();
    if (!is_test(name)) return;
    drained = !tb.dut.u_ftq.ftq_bpu_bimodal_update_valid && !(|tb.dut.u_ftq.ftq_bpu_tage_update_valid)
        && !tb.dut.u_ftq.ftq_bpu_itc_update_valid;
    drops = tb.dut.u_ftq.u_train.u_bimodal_queue.queue_drop_count
        + tb.dut.u_ftq.u_train.u_itc_queue.queue_drop_count
        + tb.dut.u_ftq.u_train.g_tage_queue[0].u_tage_queue.queue_drop_count
        + tb.dut.u_ftq.u_train.g_tage_queue[1].u_tage_queue.queue_drop_count
        + tb.dut.u_ftq.u_train.g_tage_queue[2].u_tage_queue.queue_drop_count
        + tb.dut.u_ftq.u_train.g_tage_queue[3].u_tage_queue.queue_drop_count;
    evictions = tb.dut.u_ftq.u_train.u_bimodal_queue.queue_evict_count
        + tb.dut.u_ftq.u_train.u_itc_queue.queue_evict_count
        + tb.dut.u_ftq.u_train.g_tage_queue[0].u_tage_queue.queue_evict_count
        + tb.dut.u_ftq.u_train.g_tage_queue[1].u_tage_queue.queue_evict_count
        + tb.dut.u_ftq.u_train.g_tage_queue[2].u_tage_queue.queue_evict_count
        + tb.dut.u_ftq.u_train.g_tage_queue[3].u_tage_queue.queue_evict_count;
    compare_arrays();
    $display("train: %0d bimodal, %0d tagged (%0d allocated) and %0d ITC entries compared, %0d mismatches",
             checked_bimodal, checked_tage, allocated_tage, checked_itc, mismatches);
    $display("train: %0d writes dropped on a full queue, %0d recent writes evicted while needed", drops, evictions);
    require(planted_position > 0 && planted_position < loop_position,
            $sformatf("the BTB was planted before the loop started (trace position %0d, loop at %0d)", planted_position,
                      loop_position));
    require(drained, "the training queues drained before the arrays were read");
    require(checked_bimodal > 0 && allocated_tage > 0 && checked_itc > 0,
            "bimodal counters, allocated tagged entries and ITC entries were compared");
    require(mismatches == 0, $sformatf("every array entry equals the model (%0d mismatches)", mismatches));
  endfunction

endmodule
