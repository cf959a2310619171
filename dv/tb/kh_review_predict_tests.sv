// Prediction review cases at the top level

module kh_review_predict_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              redirect_valid,
    input backend_redirect_t redirect
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam logic [PC_WIDTH-1:0] LOOP_BASE = 40'h00_8006_0000;
  localparam logic [PC_WIDTH-1:0] RETURN_BASE = 40'h00_8007_0000;
  localparam logic [PC_WIDTH-1:0] ALIAS_BASE = 40'h00_8000_0000;
  localparam int unsigned LOOP_UOPS = 7;
  localparam int unsigned LOOP_BYTES = 22;
  localparam int unsigned LOOP_WARMUP_PASSES = 100;
  localparam int unsigned LOOP_PASSES = 300;
  localparam int unsigned LOOP_FIRST_MEASURED = 100;
  localparam int unsigned LOOP_LAST_MEASURED = 200;
  localparam int unsigned LOOP_MIN_BLOCKS = 60;
  localparam int unsigned RETURN_ROUNDS = 400;
  localparam int unsigned RETURN_WARMUP_ROUNDS = 100;
  localparam int unsigned ALIAS_ROUNDS = 400;
  localparam int unsigned ALIAS_POSITION = 12;
  localparam int unsigned POKE_INTERVAL = 8;
  localparam logic [2:0] BIMODAL_STRONG_TAKEN = 3'b011;
  localparam logic [PC_WIDTH-1:0] TRAIN_BASE = 40'h00_8008_0200;
  localparam int unsigned TRAIN_JUMPS = 4;
  localparam int unsigned RETIRE_ROUNDS = 1500;
  localparam int unsigned FULL_FILLERS = 6;
  localparam int unsigned FULL_ROUNDS = 400;
  localparam int unsigned FILLER_POSITION = 6;
  localparam logic [PC_WIDTH-1:0] FILLER_TARGET = 40'h00_8008_4000;
  localparam logic [PC_WIDTH-1:0] HOLD_WINDOW = TRAIN_BASE + 40'h100;
  localparam int unsigned HOLD_PASSES = 24;
  localparam int unsigned STALL_SPACING = 200;
  localparam int unsigned STALL_CYCLES = 60;
  localparam longint unsigned RETIRE_SETTLE = 200;

  string active_test;
  bit active;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"review_loop7_blocks", "review_loop7_second_half", "review_return_defer", "review_btb_alias",
                        "review_train_retire", "review_train_queue_full"};
  endfunction

  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    active = 1;
    l1i_max_latency = 2;
    l1i_ready_percent = 100;
    itlb_max_latency = 1;
    itlb_ready_percent = 100;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    mispredict_max_delay = 8;
    commit_latency = 6;
    return 1;
  endfunction

  // Set that a block starting in the first half of its window reads for that window. Both the
  // current index and the start-half index give the plain window bits there.
  function automatic logic [BTB_SET_WIDTH-1:0] first_half_set(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    return window[WINDOW_OFFSET_WIDTH+:BTB_SET_WIDTH];
  endfunction

  // Block writes into the FTQ
  logic block_written;
  ftq_block_t written_block;

  assign block_written = tb.dut.bpu_ftq_write_valid_p3 === 1'b1 && tb.dut.ftq_bpu_ready === 1'b1
      && tb.dut.ftq_bpu_restart_valid !== 1'b1;
  assign written_block = tb.dut.bpu_ftq_block_p3;

  // Loops of seven uops at each start halfword

  int loop_offsets[$];
  bit loop_short_branch;
  logic [PC_WIDTH-1:0] loop_head[16];
  logic [PC_WIDTH-1:0] loop_branch[16];
  int loop_first_position[16];
  int loop_last_position[16];
  int unsigned loop_head_blocks[16];
  int unsigned loop_other_blocks[16];
  int unsigned loop_mispredicts[16];

  // Six plain instructions and a backward branch, 22 bytes in all
  function automatic void loop_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] exits[16];
    region_low = LOOP_BASE;
    foreach (loop_offsets[i]) begin
      int offset;
      logic [PC_WIDTH-1:0] pc;
      int lengths[$];
      offset = loop_offsets[i];
      lengths = loop_short_branch ? '{2, 2, 4, 4, 4, 4} : '{2, 2, 2, 4, 4, 4};
      lengths.shuffle();
      loop_head[offset] = LOOP_BASE + 40'h100 * offset + 2 * offset;
      pc = loop_head[offset];
      foreach (lengths[j]) pc = emit_mutable(pc, lengths[j] == 2);
      loop_branch[offset] = pc;
      if (loop_short_branch) begin
        add_slot(pc, {16'h0, enc_cbranch(1'b1, 0, int'(loop_head[offset] - pc))}, SLOT_PLAIN);
        pc += 2;
      end else begin
        add_slot(pc, enc_b(int'(loop_head[offset] - pc), 0, 1, 1), SLOT_PLAIN);
        pc += 4;
      end
      if (pc - loop_head[offset] != LOOP_BYTES) fail("a review loop is not 22 bytes long");
      exits[offset] = pc;
      add_slot(pc, enc_j(0, 0), SLOT_PLAIN);
    end
    foreach (loop_offsets[i])
      patch_jump(exits[loop_offsets[i]], loop_head[loop_offsets[(i + 1) % loop_offsets.size()]]);
    region_high = LOOP_BASE + 40'h1000;

    // Run every loop once ahead of the measured round, because prediction waits for the init sweep
    trace.delete();
    foreach (loop_offsets[i]) void'(append_loop(loop_head[loop_offsets[i]], LOOP_WARMUP_PASSES, '0));
    foreach (loop_offsets[i]) begin
      int offset, first;
      offset = loop_offsets[i];
      first = trace.size();
      void'(append_loop(loop_head[offset], LOOP_PASSES, '0));
      loop_first_position[offset] = first + LOOP_UOPS * LOOP_FIRST_MEASURED;
      loop_last_position[offset] = first + LOOP_UOPS * LOOP_LAST_MEASURED;
      $display("program: loop at halfword %0d, head %h, %0d-byte branch at %h (window %h)", offset,
               loop_head[offset], loop_short_branch ? 2 : 4, loop_branch[offset], window_base(loop_branch[offset]));
    end
  endfunction

  function automatic int measured_loop();
    /*verilator no_inline_task*/
    int position;
    position = tb.backend.committed_position;
    foreach (loop_offsets[i]) begin
      int offset;
      offset = loop_offsets[i];
      if (position >= loop_first_position[offset] && position < loop_last_position[offset]) return offset;
    end
    return -1;
  endfunction

  // Count the blocks of the measured loop: every one must start at the head and end taken at the branch
  always @(posedge clk) begin
    if (rst_n && active && loop_offsets.size() > 0) begin
      int offset;
      offset = measured_loop();
      if (offset >= 0) begin
        if (block_written && written_block.start_pc >= window_base(loop_head[offset])
            && written_block.start_pc <= loop_branch[offset]) begin
          if (written_block.start_pc == loop_head[offset] && written_block.end_kind == END_TAKEN
              && written_block.next_pc == loop_head[offset])
            loop_head_blocks[offset]++;
          else begin
            loop_other_blocks[offset]++;
            if (loop_other_blocks[offset] <= 4)
              $display("progress: loop at halfword %0d wrote a block from %h to %h, end %s, next %h", offset,
                       written_block.start_pc, written_block.end_pc, written_block.end_kind.name(),
                       written_block.next_pc);
          end
        end
        if (redirect_valid && redirect.kind == REDIRECT_MISPREDICT) begin
          loop_mispredicts[offset]++;
          if (loop_mispredicts[offset] <= 2)
            $display("progress: loop at halfword %0d mispredicted at %h (%s, taken %0d), restart at %h", offset,
                     redirect.pc, redirect.cfi.name(), redirect.taken, redirect.target);
        end
      end
    end
  end

  // Return from two call sites in a block with a conditional branch

  logic [PC_WIDTH-1:0] function_start;
  logic [PC_WIDTH-1:0] condition_pc;
  logic [PC_WIDTH-1:0] return_pc;
  logic [PC_WIDTH-1:0] return_sites[2];
  logic [PC_WIDTH-1:0] round_start;
  logic [PC_WIDTH-1:0] closing_jump;
  logic [PC_WIDTH-1:0] repeat_branch;
  int unsigned repeat_mispredicts_warm;
  int return_warmup_position;
  int unsigned returns_warm;
  int unsigned return_mispredicts_warm;
  int unsigned condition_mispredicts_warm;
  int unsigned other_mispredicts_warm;
  int unsigned bimodal_pokes;
  int unsigned bimodal_not_taken_seen;
  int unsigned function_blocks_warm;
  int unsigned p1_overrides_warm;
  int unsigned p2_overrides_warm;

  function automatic bit return_warm();
    /*verilator no_inline_task*/
    return return_warmup_position > 0 && tb.backend.committed_position >= return_warmup_position;
  endfunction

  function automatic logic [PC_WIDTH-1:0] fill(logic [PC_WIDTH-1:0] pc, int count);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) pc = emit_mutable(pc, chance(50));
    return pc;
  endfunction

  // Function: a plain instruction, the branch (never taken), a plain instruction and the return, in
  // the first half of one window
  function automatic void return_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc, site_window[2];
    region_low = RETURN_BASE;
    function_start = RETURN_BASE + 40'h404;
    pc = emit_mutable(function_start, 1'b0);
    condition_pc = pc;
    add_slot(pc, enc_b(8, 11, 10, 0), SLOT_PLAIN);
    pc = emit_mutable(pc + 4, 1'b0);
    return_pc = pc;
    add_slot(pc, enc_i(0, 1, 0, 0, 7'h67), SLOT_PLAIN);

    // Two call sites in windows of their own, the first run twice by a branch after its return, so
    // that the guess of the function's block is right on the second call and wrong on the third
    round_start = RETURN_BASE + 40'h802;
    site_window[0] = round_start;
    site_window[1] = RETURN_BASE + 40'h886;
    pc = fill(site_window[0], 2);
    add_slot(pc, enc_j(int'(function_start - pc), 1), SLOT_PLAIN);
    return_sites[0] = pc + 4;
    pc = fill(pc + 4, 1);
    repeat_branch = pc;
    add_slot(pc, enc_b(int'(site_window[0] - pc), 13, 12, 1), SLOT_PLAIN);
    pc = fill(pc + 4, 1);
    add_slot(pc, enc_j(int'(site_window[1] - pc), 0), SLOT_PLAIN);
    pc = fill(site_window[1], 3);
    add_slot(pc, enc_j(int'(function_start - pc), 1), SLOT_PLAIN);
    return_sites[1] = pc + 4;
    pc = fill(pc + 4, 1);
    closing_jump = pc;
    add_slot(pc, enc_j(int'(round_start - pc), 0), SLOT_PLAIN);
    region_high = RETURN_BASE + 40'h1000;
  endfunction

  function automatic void return_walk();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc, stack[$];
    int round;
    bit repeated;
    trace.delete();
    repeated = 0;
    pc = round_start;
    round = 0;
    for (int step = 0; step < 1000000; step++) begin
      uop_t decoded;
      logic [PC_WIDTH-1:0] fall_through, target;
      decoded = kh_ref_pkg::decode(pc, bits_at(pc));
      fall_through = pc + kh_ref_pkg::instruction_length(pc);
      target = pc + sext_imm(decoded.imm);
      if (round == RETURN_WARMUP_ROUNDS && return_warmup_position == 0) return_warmup_position = trace.size();
      trace.push_back(pc);
      if (decoded.trap) begin
        fail($sformatf("the return program has an illegal instruction at %h", pc));
        return;
      end
      case (decoded.cfi)
        CFI_BRANCH: begin
          if (pc == repeat_branch && !repeated) begin
            repeated = 1;
            pc = target;
          end else begin
            if (pc == repeat_branch) repeated = 0;
            pc = fall_through;
          end
        end
        CFI_CALL: begin
          stack.push_back(fall_through);
          pc = target;
        end
        CFI_RETURN: begin
          if (stack.size() == 0) begin
            fail($sformatf("return at %h with an empty call stack", pc));
            return;
          end
          pc = stack.pop_back();
        end
        CFI_JUMP: begin
          if (pc == closing_jump) begin
            round++;
            if (round == RETURN_ROUNDS) break;
          end
          pc = target;
        end
        CFI_NONE: pc = fall_through;
        default: begin
          fail($sformatf("the return program has an unexpected transfer at %h", pc));
          return;
        end
      endcase
    end
    $display("program: function at %h, branch at %h never taken, return at %h to %h (twice a round) and %h, %0d rounds, warm-up of %0d (trace position %0d)",
             function_start, condition_pc, return_pc, return_sites[0], return_sites[1], RETURN_ROUNDS,
             RETURN_WARMUP_ROUNDS, return_warmup_position);
  endfunction

  always @(posedge clk) begin
    if (rst_n && active && return_warmup_position > 0 && return_warm()) begin
      if (redirect_valid && redirect.kind == REDIRECT_MISPREDICT) begin
        if (redirect.pc == return_pc) return_mispredicts_warm++;
        else if (redirect.pc == condition_pc) condition_mispredicts_warm++;
        else if (redirect.pc == repeat_branch) repeat_mispredicts_warm++;
        else other_mispredicts_warm++;
        $display("progress: mispredict at %h after the warm-up, restart at %h", redirect.pc, redirect.target);
      end
      if (block_written && written_block.start_pc == function_start) function_blocks_warm++;
      if (tb.cycle_probe.override_p1_taken === 1'b1) p1_overrides_warm++;
      if (tb.cycle_probe.override_p2_taken === 1'b1) p2_overrides_warm++;
    end
  end

  // Bimodal slot 0 of the function's block, counter in bits 1:0 and parity in bit 2
  function automatic logic [2:0] bimodal_slot(logic [PC_WIDTH-1:0] start);
    /*verilator no_inline_task*/
    logic [BIMODAL_ROW_WIDTH-1:0] row;
    logic [5:0] word;
    row = bimodal_row(start);
    word = row[0] ? tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram.peek(row[BIMODAL_ROW_WIDTH-1:1]) :
                    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.peek(row[BIMODAL_ROW_WIDTH-1:1]);
    return word[2:0];
  endfunction

  function automatic void set_bimodal_slot(logic [PC_WIDTH-1:0] start, logic [2:0] value);
    /*verilator no_inline_task*/
    logic [BIMODAL_ROW_WIDTH-1:0] row;
    logic [5:0] word;
    row = bimodal_row(start);
    word = row[0] ? tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram.peek(row[BIMODAL_ROW_WIDTH-1:1]) :
                    tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.peek(row[BIMODAL_ROW_WIDTH-1:1]);
    word[2:0] = value;
    if (row[0]) tb.dut.u_bpu.u_tage.g_bimodal_bank[1].u_ram.poke(row[BIMODAL_ROW_WIDTH-1:1], word);
    else tb.dut.u_bpu.u_tage.g_bimodal_bank[0].u_ram.poke(row[BIMODAL_ROW_WIDTH-1:1], word);
  endfunction

  // Hold the branch's bimodal counter at strongly taken, so that the tagged tables, which learn not
  // taken from the mispredicts, disagree with it on every lookup. Periodic BIST is stopped because it
  // clears rows under the hold.
  task automatic return_events();
    /*verilator no_inline_task*/
    logic [2:0] slot;
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);
    $display("progress: periodic BIST off, bimodal counter of the block at %h held at strongly taken", function_start);
    forever begin
      repeat (POKE_INTERVAL) @(negedge clk);
      if (!rst_n) continue;
      slot = bimodal_slot(function_start);
      if (slot != BIMODAL_STRONG_TAKEN) begin
        if (slot[1] == 1'b0) bimodal_not_taken_seen++;
        set_bimodal_slot(function_start, BIMODAL_STRONG_TAKEN);
        bimodal_pokes++;
      end
    end
  endtask

  // Way planted for one window and looked for by a block of a window 16 KB above it

  logic [PC_WIDTH-1:0] planted_window;
  logic [PC_WIDTH-1:0] alias_window;
  logic [PC_WIDTH-1:0] alias_start;
  logic [PC_WIDTH-1:0] bogus_target;
  logic [PC_WIDTH-1:0] alias_closing_jump;
  int unsigned alias_plants;
  int unsigned planted_blocks;
  int unsigned planted_followed;
  int unsigned alias_blocks;
  int unsigned alias_followed;

  // Window X runs from its base to a jump into the second half of window Y, 16 KB above, which
  // jumps back to X. Halfword 12 of both windows holds a plain instruction.
  function automatic void alias_program();
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] pc;
    planted_window = ALIAS_BASE + 40'h141c0;
    alias_window = ALIAS_BASE + 40'h181c0;
    alias_start = alias_window + 16;
    bogus_target = ALIAS_BASE + 40'h14300;
    region_low = ALIAS_BASE + 40'h14000;
    pc = planted_window;
    while (pc < planted_window + 28) pc = emit_mutable(pc, planted_window + 28 - pc < 4 || chance(50));
    add_slot(pc, enc_j(int'(alias_start - pc), 0), SLOT_PLAIN);
    pc = alias_start;
    while (pc < alias_window + 28) pc = emit_mutable(pc, alias_window + 28 - pc < 4 || chance(50));
    alias_closing_jump = pc;
    add_slot(pc, enc_j(int'(planted_window - pc), 0), SLOT_PLAIN);
    pc = bogus_target;
    for (int i = 0; i < 4; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(int'(planted_window - pc), 0), SLOT_PLAIN);
    region_high = ALIAS_BASE + 40'h18400;

    trace.delete();
    for (int round = 0; round < ALIAS_ROUNDS; round++) begin
      pc = planted_window;
      while (1) begin
        trace.push_back(pc);
        if (pc == alias_closing_jump) break;
        if (kh_ref_pkg::decode(pc, bits_at(pc)).cfi == CFI_JUMP) pc = alias_start;
        else pc = pc + kh_ref_pkg::instruction_length(pc);
      end
    end
    $display("program: window %h (BTB set %0d, tag %h) and the second half of window %h (tag %h), %0d rounds",
             planted_window, first_half_set(planted_window), kh_ref_pkg::reference_btb_tag(planted_window),
             alias_window, kh_ref_pkg::reference_btb_tag(alias_window), ALIAS_ROUNDS);
  endfunction

  // Way of a window read from its first half: a jump at the position to a target off the committed path
  function automatic btb_entry_t bogus_entry(logic [PC_WIDTH-1:0] window, int unsigned position,
                                             logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    btb_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.offset = HALFWORD_INDEX_WIDTH'(position);
    entry.cfi = CFI_JUMP;
    entry.compressed = 1'b0;
    entry.tag = kh_ref_pkg::reference_btb_tag(window);
    entry.target = target[BTB_TARGET_WIDTH:1];
    return entry;
  endfunction

  function automatic void poke_row(logic [BTB_SET_WIDTH-1:0] set, logic [BTB_ROW_WIDTH-1:0] row_bits);
    /*verilator no_inline_task*/
    case (set[BTB_BANK_WIDTH-1:0])
      0: tb.dut.u_bpu.u_btb.g_bank[0].u_ram.poke(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH], row_bits);
      1: tb.dut.u_bpu.u_btb.g_bank[1].u_ram.poke(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH], row_bits);
      2: tb.dut.u_bpu.u_btb.g_bank[2].u_ram.poke(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH], row_bits);
      default: tb.dut.u_bpu.u_btb.g_bank[3].u_ram.poke(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH], row_bits);
    endcase
  endfunction

  // Plant the way again when a decoder redirect has cleared it. The way is put where it was, or in
  // an empty way, so that the trained transfers of the window are kept.
  function automatic bit plant_bogus(logic [PC_WIDTH-1:0] window, int unsigned position,
                                     logic [PC_WIDTH-1:0] target);
    /*verilator no_inline_task*/
    logic [BTB_SET_WIDTH-1:0] set;
    logic [BTB_ROW_WIDTH-1:0] row_bits;
    btb_entry_t planted;
    int target_way;
    set = first_half_set(window);
    planted = bogus_entry(window, position, target);
    row_bits = btb_row(set);
    target_way = -1;
    for (int way = 0; way < BTB_WAYS; way++) begin
      btb_entry_t entry;
      entry = btb_entry_t'(row_bits[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
      if (row_bits[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH] == kh_ecc_pkg::secded_encode(planted)) return 0;
      if (target_way < 0 && entry.valid && entry.tag == planted.tag && entry.offset == planted.offset) target_way = way;
    end
    for (int way = 0; way < BTB_WAYS && target_way < 0; way++) begin
      btb_entry_t entry;
      entry = btb_entry_t'(row_bits[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
      if (!entry.valid) target_way = way;
    end
    if (target_way < 0) target_way = BTB_WAYS - 1;
    row_bits[BTB_CODE_WIDTH*target_way+:BTB_CODE_WIDTH] = kh_ecc_pkg::secded_encode(planted);
    poke_row(set, row_bits);
    return 1;
  endfunction

  function automatic void plant_alias();
    /*verilator no_inline_task*/
    if (plant_bogus(planted_window, ALIAS_POSITION, bogus_target)) alias_plants++;
  endfunction

  task automatic alias_events();
    /*verilator no_inline_task*/
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);
    $display("progress: periodic BIST off, way for window %h kept planted in set %0d", planted_window,
             first_half_set(planted_window));
    forever begin
      repeat (POKE_INTERVAL) @(negedge clk);
      if (rst_n) plant_alias();
    end
  endtask

  // Blocks of X must follow the planted way, blocks of Y must never
  always @(posedge clk) begin
    if (rst_n && active && active_test == "review_btb_alias" && block_written) begin
      if (written_block.start_pc == planted_window) begin
        planted_blocks++;
        if (written_block.next_pc == bogus_target) planted_followed++;
      end
      if (written_block.start_pc >= alias_window + 16 && written_block.start_pc < alias_window + 32) begin
        alias_blocks++;
        if (written_block.next_pc == bogus_target
            || (written_block.end_kind != END_WINDOW && written_block.end_pc == alias_window + 2 * ALIAS_POSITION)) begin
          alias_followed++;
          if (alias_followed <= 4)
            $display("progress: block from %h predicted a transfer at %h to %h, which window %h does not hold",
                     written_block.start_pc, written_block.end_pc, written_block.next_pc, alias_window);
        end
      end
    end
  end

  // Training bursts on sets with more taken jumps than ways

  int unsigned train_fillers;
  logic [PC_WIDTH-1:0] filler_windows[$];
  int unsigned filler_plants;
  int unsigned stalls;
  int unsigned retire_writes;
  longint unsigned cycle;
  longint unsigned release_cycle;
  longint unsigned retire_cycle[$];
  logic [BTB_WAYS-1:0] retire_mask[$];
  int unsigned train_writes;
  int unsigned retired_checks;
  int unsigned retired_changed;
  int unsigned follow_checks;
  int unsigned lost_allocations;
  logic [PERF_COUNTER_WIDTH-1:0] drops_at_start;
  bit train_started;
  btb_entry_t last_base[int][BTB_WAYS];
  btb_entry_t last_write[int][BTB_WAYS];

  always @(posedge clk) cycle++;

  // Two windows 32 KB apart share one BTB set and hold four jumps over one instruction each, so the
  // set has more taken jumps than ways and every pass allocates. Filler windows in other sets hold
  // plain code and a jump to the next window. Their planted jumps are cleared on every pass, which
  // writes their sets without moving the round-robin way. In the queue test a one-block loop then
  // reads a set in the bank of the allocating set on every lookup, so that writes to that bank wait.
  function automatic void train_program(int unsigned rounds);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] windows[$], pc;
    region_low = TRAIN_BASE;
    windows.push_back(TRAIN_BASE);
    windows.push_back(TRAIN_BASE + 40'h8000);
    for (int f = 0; f < train_fillers; f++) begin
      filler_windows.push_back(TRAIN_BASE + 40'h40 * (f + 1));
      windows.push_back(filler_windows[f]);
    end
    foreach (windows[w]) begin
      logic [PC_WIDTH-1:0] next;
      next = windows[(w + 1) % windows.size()];
      if (w < 2) begin
        for (int k = 0; k < TRAIN_JUMPS; k++) begin
          logic [PC_WIDTH-1:0] target;
          pc = windows[w] + 8 * k;
          target = k < TRAIN_JUMPS - 1 ? pc + 8 : next;
          add_slot(pc, enc_j(int'(target - pc), 0), SLOT_PLAIN);
          void'(emit_mutable(pc + 4, 1'b0));
        end
      end else begin
        for (pc = windows[w]; pc < windows[w] + 28; pc += 4) void'(emit_mutable(pc, 1'b0));
        add_slot(pc, enc_j(int'(next - pc), 0), SLOT_PLAIN);
      end
    end
    if (train_fillers > 0) begin
      void'(emit_mutable(HOLD_WINDOW, 1'b0));
      void'(emit_mutable(HOLD_WINDOW + 4, 1'b0));
      add_slot(HOLD_WINDOW + 8, enc_b(-8, 0, 1, 1), SLOT_PLAIN);
      add_slot(HOLD_WINDOW + 12, enc_j(int'(TRAIN_BASE - (HOLD_WINDOW + 12)), 0), SLOT_PLAIN);
      patch_jump(filler_windows[train_fillers-1] + 28, HOLD_WINDOW);
    end
    pc = FILLER_TARGET;
    for (int i = 0; i < 4; i++) pc = emit_mutable(pc, 1'b0);
    add_slot(pc, enc_j(int'(TRAIN_BASE - pc), 0), SLOT_PLAIN);
    region_high = TRAIN_BASE + 40'h8040;
    if (train_fillers > 0 && first_half_set(HOLD_WINDOW) % BTB_BANKS != first_half_set(TRAIN_BASE) % BTB_BANKS)
      fail("the hold loop does not read the bank of the allocating set");

    trace.delete();
    for (int round = 0; round < rounds; round++) begin
      foreach (windows[w])
        for (int k = 0; k < (w < 2 ? TRAIN_JUMPS : 8); k++) trace.push_back(windows[w] + (w < 2 ? 8 : 4) * k);
      if (train_fillers > 0) begin
        for (int pass = 0; pass < HOLD_PASSES; pass++)
          for (int i = 0; i < 3; i++) trace.push_back(HOLD_WINDOW + 4 * i);
        trace.push_back(HOLD_WINDOW + 12);
      end
    end
    $display("program: %0d jumps in BTB set %0d, %0d filler windows with planted jumps, %0d rounds", 2 * TRAIN_JUMPS,
             first_half_set(TRAIN_BASE), train_fillers, rounds);
  endfunction

  // Ways retired by every RETIRE value in force over the settle time
  function automatic logic [BTB_WAYS-1:0] settled_retired();
    /*verilator no_inline_task*/
    logic [BTB_WAYS-1:0] mask;
    mask = '1;
    if (retire_cycle.size() == 0) return '0;
    for (int i = retire_cycle.size() - 1; i >= 0; i--) begin
      mask &= retire_mask[i];
      if (retire_cycle[i] + RETIRE_SETTLE <= cycle) return mask;
    end
    return '0;
  endfunction

  function automatic logic [BTB_ROW_WIDTH-1:0] btb_row(logic [BTB_SET_WIDTH-1:0] set);
    /*verilator no_inline_task*/
    case (set[BTB_BANK_WIDTH-1:0])
      0: return tb.dut.u_bpu.u_btb.g_bank[0].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      1: return tb.dut.u_bpu.u_btb.g_bank[1].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      2: return tb.dut.u_bpu.u_btb.g_bank[2].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      default: return tb.dut.u_bpu.u_btb.g_bank[3].u_ram.peek(set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
    endcase
  endfunction

  // Check every BTB write the array takes, against the row it replaces. A way retired for the
  // settle time must keep its content. A way that the previous write of the set changed must not
  // go back to its content before that write, because only an allocation can move a way and the
  // round-robin way steps past the way just allocated while fewer than three ways are retired.
  always @(negedge clk) begin
    if (rst_n && active && train_started && tb.dut.u_ftq.ftq_bpu_btb_update_valid === 1'b1
        && tb.dut.u_ftq.bpu_ftq_btb_update_ready === 1'b1) begin
      btb_update_t update;
      logic [BTB_ROW_WIDTH-1:0] row;
      logic [BTB_WAYS-1:0] retired, current;
      int set;
      update = tb.dut.u_ftq.ftq_bpu_btb_update;
      set = int'(update.set);
      row = btb_row(update.set);
      retired = settled_retired();
      current = retire_mask.size() > 0 ? retire_mask[$] : '0;
      train_writes++;
      for (int way = 0; way < BTB_WAYS; way++) begin
        btb_entry_t stored;
        stored = btb_entry_t'(row[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
        if (retired[way]) begin
          retired_checks++;
          if (update.ways[way] !== stored) begin
            retired_changed++;
            fail($sformatf("BTB write to set %0d changes way %0d, retired since cycle %0d or earlier: tag %h offset %0d to tag %h offset %0d",
                           set, way, cycle - RETIRE_SETTLE, stored.tag, stored.offset, update.ways[way].tag,
                           update.ways[way].offset));
          end
        end
        if (set == int'(first_half_set(TRAIN_BASE)) && last_write.exists(set) && !current[way] && !retired[way]
            && last_write[set][way] != last_base[set][way] && stored == last_write[set][way]) begin
          follow_checks++;
          if (update.ways[way] == last_base[set][way]) begin
            lost_allocations++;
            if (lost_allocations <= 8)
              $display("progress: cycle %0d: BTB write to set %0d puts way %0d back to tag %h offset %0d, dropping the tag %h offset %0d that the previous write allocated (RETIRE %b since cycle %0d, commit stall %0d released at cycle %0d)",
                       cycle, set, way, last_base[set][way].tag, last_base[set][way].offset, last_write[set][way].tag,
                       last_write[set][way].offset, current, retire_cycle.size() > 0 ? retire_cycle[$] : 0, stalls,
                       release_cycle);
          end
        end
      end
      for (int way = 0; way < BTB_WAYS; way++) begin
        last_base[set][way] = btb_entry_t'(row[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
        last_write[set][way] = update.ways[way];
      end
    end
  end

  function automatic void plant_fillers();
    /*verilator no_inline_task*/
    foreach (filler_windows[f])
      if (plant_bogus(filler_windows[f], FILLER_POSITION, FILLER_TARGET)) filler_plants++;
  endfunction

  task automatic release_commit(int unsigned saved);
    /*verilator no_inline_task*/
    commit_latency = saved;
    foreach (tb.backend.commit_queue[i]) tb.backend.commit_queue[i].due = tb.backend.cycle + commit_latency;
    release_cycle = cycle;
  endtask

  // Stall commit so that the FTQ fills, release it so that the trainings of the stalled entries
  // run in consecutive cycles, and in the retire test change RETIRE during the burst
  task automatic train_events(bit change_retire);
    /*verilator no_inline_task*/
    logic [BTB_WAYS-1:0] masks[$] = '{4'b0000, 4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b0110, 4'b1100,
                                      4'b1001, 4'b0101, 4'b1010};
    int unsigned saved;
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);
    while (!tb.dut.u_safety.bist_init_done) @(posedge clk);
    drops_at_start = tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count;
    train_started = 1;
    $display("progress: periodic BIST off, init sweep done at trace position %0d", tb.backend.committed_position);
    saved = commit_latency;
    while (!tb.backend.done) begin
      repeat (STALL_SPACING / POKE_INTERVAL) begin
        repeat (POKE_INTERVAL) @(negedge clk);
        plant_fillers();
      end
      commit_latency = 100_000;
      repeat (STALL_CYCLES) @(posedge clk);
      release_commit(saved);
      stalls++;
      if (change_retire) begin
        logic [BTB_WAYS-1:0] mask;
        repeat ($urandom_range(12, 0)) @(posedge clk);
        mask = masks[$urandom_range(masks.size() - 1, 0)];
        tb.apb.write_strobe(offset_of("RETIRE"), 32'(mask));
        retire_cycle.push_back(cycle);
        retire_mask.push_back(mask);
        retire_writes++;
      end
      if (stalls % 20 == 0)
        $display("progress: %0d commit stalls, %0d RETIRE writes, %0d BTB writes checked", stalls, retire_writes,
                 train_writes);
    end
  endtask

  function automatic void build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      "review_loop7_blocks": begin
        for (int offset = 0; offset < 16; offset++) loop_offsets.push_back(offset);
        loop_short_branch = 0;
        loop_program();
      end
      "review_loop7_second_half": begin
        for (int offset = 8; offset < 16; offset++) loop_offsets.push_back(offset);
        loop_short_branch = 1;
        loop_program();
      end
      "review_return_defer": begin
        return_program();
        return_walk();
      end
      "review_btb_alias": alias_program();
      "review_train_retire": begin
        train_fillers = 0;
        train_program(RETIRE_ROUNDS);
      end
      "review_train_queue_full": begin
        train_fillers = FULL_FILLERS;
        train_program(FULL_ROUNDS);
      end
      default: ;
    endcase
  endfunction

  task automatic run_events(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      "review_return_defer": return_events();
      "review_btb_alias": alias_events();
      "review_train_retire": train_events(1'b1);
      "review_train_queue_full": train_events(1'b0);
      default: ;
    endcase
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    case (name)
      // One line for every start halfword that missed, so that the known loops fail with one stable
      // message and any other halfword changes it. The counts are in the report lines.
      "review_loop7_blocks", "review_loop7_second_half": begin
        string missed;
        missed = "";
        foreach (loop_offsets[i]) begin
          int offset;
          offset = loop_offsets[i];
          if (loop_head_blocks[offset] < LOOP_MIN_BLOCKS || loop_other_blocks[offset] != 0)
            missed = {missed, $sformatf(" %0d", offset)};
        end
        require(missed == "",
                $sformatf("the 7-uop loops with a %0d-byte backward branch wrote one block a pass from the head to the branch, at least %0d and no other, at every start halfword (missed at%s)",
                          loop_short_branch ? 2 : 4, LOOP_MIN_BLOCKS, missed));
      end
      "review_return_defer": begin
        require(return_warm(), "the warm-up ended");
        require(function_blocks_warm >= 600,
                $sformatf("the function's block was written after the warm-up (%0d)", function_blocks_warm));
        require(condition_mispredicts_warm == 0,
                $sformatf("the branch held taken in the bimodal table was predicted not taken after the warm-up (%0d mispredicts)",
                          condition_mispredicts_warm));
        require(return_mispredicts_warm == 0,
                $sformatf("no mispredict at the return after the warm-up (%0d)", return_mispredicts_warm));
        require(other_mispredicts_warm == 0,
                $sformatf("no other mispredict after the warm-up (%0d)", other_mispredicts_warm));
      end
      "review_btb_alias": begin
        require(alias_plants > 0, "the way was planted");
        require(planted_followed > 0,
                $sformatf("a block of window %h followed the planted way (%0d of %0d blocks)", planted_window,
                          planted_followed, planted_blocks));
        require(alias_blocks >= 300,
                $sformatf("blocks of the second half of window %h were written (%0d)", alias_window, alias_blocks));
        require(alias_followed == 0,
                $sformatf("no block of window %h predicted the planted transfer (%0d of %0d did)", alias_window,
                          alias_followed, alias_blocks));
      end
      // The retire test's undone allocations and the queue test's missing drop are the known
      // shortfalls, checked last with messages of their own
      "review_train_retire", "review_train_queue_full": begin
        require(stalls >= 20, $sformatf("at least 20 commit stalls released in a burst (%0d)", stalls));
        require(follow_checks >= 100,
                $sformatf("at least 100 ways changed by one BTB write were checked in the next write of the set (%0d)",
                          follow_checks));
        if (name == "review_train_retire") begin
          require(retire_writes >= 20, $sformatf("at least 20 RETIRE writes during training bursts (%0d)", retire_writes));
          require(retired_checks >= 50,
                  $sformatf("at least 50 retired ways checked in BTB writes (%0d)", retired_checks));
          require(retired_changed == 0, $sformatf("no BTB write changed a retired way (%0d did)", retired_changed));
          require(lost_allocations == 0,
                  $sformatf("no allocation of the thrashed BTB set undone by the next write of the set while RETIRE changes (%0d of %0d followed)",
                            lost_allocations, follow_checks));
        end else begin
          require(lost_allocations == 0,
                  $sformatf("no BTB write put a way back to its content before the previous write of the set (%0d did)",
                            lost_allocations));
          require(tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count != drops_at_start,
                  "the commit bursts beside the filler plants filled the BTB training queue so that it dropped a write");
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (!active) return;
    foreach (loop_offsets[i]) begin
      int offset;
      offset = loop_offsets[i];
      $display("review loop: halfword %0d, blocks from the head %0d, other blocks %0d, mispredicts %0d",
               offset, loop_head_blocks[offset], loop_other_blocks[offset], loop_mispredicts[offset]);
    end
    if (active_test == "review_return_defer")
      $display("review return: after the warm-up %0d function blocks, mispredicts at the return %0d, at the branch %0d, at the repeat branch %0d, elsewhere %0d, P1 overrides %0d, P2 overrides %0d; bimodal counter reset %0d times (%0d read not taken)",
               function_blocks_warm, return_mispredicts_warm, condition_mispredicts_warm, repeat_mispredicts_warm,
               other_mispredicts_warm, p1_overrides_warm, p2_overrides_warm, bimodal_pokes, bimodal_not_taken_seen);
    if (active_test inside {"review_train_retire", "review_train_queue_full"})
      $display("review training: %0d filler plants, %0d commit stalls, %0d RETIRE writes, %0d BTB writes, %0d retired ways checked (%0d changed), %0d allocations followed (%0d lost), %0d writes dropped on a full queue",
               filler_plants, stalls, retire_writes, train_writes, retired_checks, retired_changed, follow_checks, lost_allocations,
               PERF_COUNTER_WIDTH'(tb.dut.u_ftq.u_train.u_btb.u_btb_queue.queue_drop_count - drops_at_start));
    if (active_test == "review_btb_alias")
      $display("review alias: %0d plants, window %h blocks %0d (%0d followed the way), window %h second-half blocks %0d (%0d followed it)",
               alias_plants, planted_window, planted_blocks, planted_followed, alias_window, alias_blocks,
               alias_followed);
  endfunction

endmodule
