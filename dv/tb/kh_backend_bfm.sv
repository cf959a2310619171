// Back-end bus-functional model and scoreboard

module kh_backend_bfm
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic              [RENAME_WIDTH-1:0]  rename_valid,
    input  uop_t              [RENAME_WIDTH-1:0]  rename_uop,
    output logic                                  rename_ready,
    output logic                                  redirect_valid,
    output backend_redirect_t                     redirect,
    output logic                                  commit_valid,
    output logic              [FTQ_INDEX_WIDTH-1:0] commit_ftq_index
);

  typedef enum int {
    MODE_NORMAL,
    MODE_WRONG_PATH,
    MODE_TRAP,
    MODE_TARGET_FAULT,
    MODE_SETTLING,
    MODE_DONE
  } mode_e;

  // Delivered correct-path uop waiting to commit
  typedef struct {
    int              position;
    uop_t            uop;
    longint unsigned due;
    bit              wait_redirect;
    bit              trap;
    bit              flush_after;
  } inflight_t;

  mode_e mode;
  int position;
  int committed_position;
  int resume_position;
  logic [PC_WIDTH-1:0] expect_pc;
  bit after_redirect;
  bit wrong_path_trap;
  inflight_t commit_queue[$];
  longint unsigned cycle;
  longint unsigned last_progress;
  bit done;

  // Pending mispredict
  bit mispredict_pending;
  longint unsigned mispredict_cycle;
  backend_redirect_t mispredict_redirect;
  int mispredict_position;

  // Target fault in flight
  bit target_fault_active;
  logic [PC_WIDTH-1:0] fault_target;
  trap_cause_e fault_cause;

  // Second flush of a pair, with the decoy flushes still to come before it in a longer chain
  bit second_flush_pending;
  int second_flush_position;
  int unsigned decoy_flushes_left;

  // Rename ready and commit updates that a test plans, one entry a cycle from the next cycle on
  bit rename_plan[$];
  commit_plan_t commit_plan[$];
  int unsigned planned_commits;

  // Commit index state
  bit have_previous;
  logic [FTQ_INDEX_WIDTH-1:0] previous_ftq_index;

  // Last correct-path uop delivered
  bit have_last;
  uop_t last_uop;

  // What rename took in the cycle just ended, for the cycle accounting
  int unsigned cycle_correct_lanes;
  bit cycle_redirect;
  bit cycle_waits_redirect;
  bit cycle_after_last;
  event cycle_sampled;

  int stall_left;
  longint unsigned directed_flush_cycle;
  bit verbose;
  bit commit_skip_repeat;
  bit have_sent_index;
  logic [FTQ_INDEX_WIDTH-1:0] last_sent_index;

  initial begin
    verbose = $test$plusargs("verbose");
    commit_skip_repeat = $test$plusargs("commit_skip_repeat");
  end

  // Redirect chosen in this cycle
  bit redirect_next;
  backend_redirect_t redirect_payload;

  function automatic logic [PC_WIDTH-1:0] successor(uop_t uop);
    /*verilator no_inline_task*/
    if (uop.pred_taken) return uop.pred_target;
    return uop.pc + (uop.compressed ? 2 : 4);
  endfunction

  function automatic logic [PC_WIDTH-1:0] sext_imm(logic [31:0] imm);
    /*verilator no_inline_task*/
    return {{(PC_WIDTH - 32) {imm[31]}}, imm};
  endfunction

  function automatic string describe(uop_t uop);
    /*verilator no_inline_task*/
    return $sformatf("pc=%h op=%0d inst=%h trap=%0d cause=%0d tval=%h pred=%0d/%h ftq=%0d last=%0d",
                     uop.pc, uop.op, uop.inst, uop.trap, uop.trap_cause, uop.tval, uop.pred_taken,
                     uop.pred_target, uop.ftq_index, uop.last_in_block);
  endfunction

  function automatic void choose_flush(logic [PC_WIDTH-1:0] target, bit cache_flush,
                                       target_fault_e target_fault = TARGET_FAULT_NONE);
    /*verilator no_inline_task*/
    target_fault_active = target_fault != TARGET_FAULT_NONE;
    redirect_next = 1;
    redirect_payload = '0;
    redirect_payload.kind = REDIRECT_FLUSH;
    redirect_payload.target = target;
    redirect_payload.target_fault = target_fault;
    redirect_payload.cache_flush = cache_flush;
    flush_count++;
    if (verbose) $display("cycle %0d: flush to %h target fault %0d", cycle, target, target_fault);
    flush_offset_seen[target[WINDOW_OFFSET_WIDTH-1:1]]++;
  endfunction

  // Restart the committed path at a trace position
  function automatic void restart_at(int new_position);
    /*verilator no_inline_task*/
    position = new_position;
    after_redirect = 1;
    wrong_path_trap = 0;
    mispredict_pending = 0;
    if (position >= trace.size()) begin
      mode = MODE_DONE;
      expect_pc = '0;
    end else begin
      mode = MODE_NORMAL;
      expect_pc = trace[position];
    end
  endfunction

  // Handler repair: map the pages and clear the faults under the instruction
  function automatic void repair(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    for (int half = 0; half < 2; half++) begin
      logic [PC_WIDTH-1:0] va = pc + 2 * half;
      logic [VPN_WIDTH-1:0] vpn = va[PC_WIDTH-1:PAGE_OFFSET_WIDTH];
      logic [PPN_WIDTH-1:0] ppn;
      logic page_fault, access_fault;
      if (page_repair.exists(vpn)) begin
        kh_ref_pkg::map_page(vpn, page_repair[vpn], 1'b0, 1'b0);
        page_repair.delete(vpn);
      end
      kh_ref_pkg::translate(va, ppn, page_fault, access_fault);
      if (!page_fault && !access_fault) kh_ref_pkg::clear_faults({ppn, va[PAGE_OFFSET_WIDTH-1:0]}, 2);
    end
  endfunction

  function automatic void count_quadrant(uop_t uop);
    /*verilator no_inline_task*/
    logic [PPN_WIDTH-1:0] ppn;
    logic page_fault, access_fault;
    logic [15:0] halfword;
    if (!uop.compressed) begin
      quadrant_count[3]++;
      return;
    end
    kh_ref_pkg::translate(uop.pc, ppn, page_fault, access_fault);
    halfword = kh_ref_pkg::mem_read_halfword({ppn, uop.pc[PAGE_OFFSET_WIDTH-1:0]});
    quadrant_count[halfword[1:0]]++;
  endfunction

  // Prediction fields as the unit may fill them
  function automatic uop_t with_prediction(uop_t expected, uop_t got);
    /*verilator no_inline_task*/
    case (expected.cfi)
      CFI_JUMP, CFI_CALL: begin
        expected.pred_taken = 1'b1;
        expected.pred_target = got.pc + sext_imm(expected.imm);
      end
      CFI_BRANCH: begin
        expected.pred_taken = got.pred_taken;
        expected.pred_target = got.pred_taken ? got.pc + sext_imm(expected.imm) : '0;
      end
      CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN: begin
        expected.pred_taken = got.pred_taken;
        expected.pred_target = got.pred_taken ? {got.pred_target[PC_WIDTH-1:1], 1'b0} : '0;
      end
      default: begin
        expected.pred_taken = 1'b0;
        expected.pred_target = '0;
      end
    endcase
    return expected;
  endfunction

  // Scoreboard check of one correct-path uop
  function automatic void check_correct_path(uop_t got, int lane);
    /*verilator no_inline_task*/
    uop_t expected;
    string diff;
    inflight_t entry;
    logic [PC_WIDTH-1:0] followed;

    expected = with_prediction(kh_ref_pkg::expected_uop(got.pc), got);
    if (!kh_ref_pkg::compare_uop(got, expected, diff) && stale_uop.exists(got.pc)) begin
      uop_t versions[$];
      versions = stale_uop[got.pc];
      foreach (versions[version]) begin
        uop_t stale;
        string stale_diff;
        stale = with_prediction(versions[version], got);
        if (kh_ref_pkg::compare_uop(got, stale, stale_diff)) begin
          expected = stale;
          diff = "";
          stale_accepted++;
          if (verbose) $display("cycle %0d: uop at %h decoded from its bytes before an eviction notice", cycle, got.pc);
          break;
        end
      end
    end
    if (diff != "") begin
      fail($sformatf("cycle %0d lane %0d: uop at trace position %0d differs from the reference: %s\n  seen     %s\n  expected %s",
                     cycle, lane, position, diff, describe(got), describe(expected)));
      return;
    end
    if (have_last && !after_redirect && last_uop.last_in_block && got.ftq_index == last_uop.ftq_index)
      fail($sformatf("cycle %0d lane %0d: uop at %h shares FTQ entry %0d with the previous uop, which has last_in_block set",
                     cycle, lane, got.pc, got.ftq_index));

    // Statistics
    op_count[expected.op]++;
    cfi_count[expected.cfi]++;
    count_quadrant(got);
    have_last = 1;
    last_uop = got;
    after_redirect = 0;

    entry.position = position;
    entry.uop = got;
    entry.due = cycle + commit_latency;
    entry.wait_redirect = 0;
    entry.trap = expected.trap;
    entry.flush_after = 0;

    if (expected.trap) begin
      trap_record_t record;
      record.pc = got.pc;
      record.cause = expected.trap_cause;
      record.tval = expected.tval;
      trap_log.push_back(record);
      if (verbose) $display("cycle %0d: trap uop %s", cycle, describe(got));
      trap_count[expected.trap_cause]++;
      commit_queue.push_back(entry);
      mode = MODE_TRAP;
      return;
    end

    // The unit's successor is left unchecked, because the flush after the commit decides the next PC
    if (flush_after.exists(position) && position + 1 < trace.size()) begin
      entry.flush_after = 1;
      commit_queue.push_back(entry);
      position++;
      mispredict_pending = 0;
      mode = MODE_SETTLING;
      return;
    end

    followed = successor(got);
    if (position + 1 >= trace.size()) begin
      commit_queue.push_back(entry);
      position++;
      mode = MODE_DONE;
      return;
    end
    if (followed != trace[position+1]) begin
      entry.wait_redirect = 1;
      mispredict_pending = 1;
      mispredict_cycle = cycle + $urandom_range(mispredict_max_delay, 1) - 1;
      mispredict_position = position + 1;
      mispredict_redirect = '0;
      mispredict_redirect.kind = REDIRECT_MISPREDICT;
      mispredict_redirect.ftq_index = got.ftq_index;
      mispredict_redirect.pc = got.pc;
      mispredict_redirect.compressed = got.compressed;
      mispredict_redirect.cfi = expected.cfi;
      mispredict_redirect.taken = trace[position+1] != got.pc + (got.compressed ? 2 : 4);
      mispredict_redirect.target = trace[position+1];
      mode = MODE_WRONG_PATH;
      wrong_path_trap = 0;
      expect_pc = followed;
    end else begin
      position++;
      expect_pc = followed;
    end
    commit_queue.push_back(entry);
  endfunction

  function automatic void report_out_of_order(uop_t got, int lane);
    /*verilator no_inline_task*/
    if (after_redirect) begin
      fail($sformatf("cycle %0d lane %0d: first uop after the redirect to %h is at %h (old-path or stray uop)",
                     cycle, lane, expect_pc, got.pc));
      return;
    end
    if (have_last && got.pc == last_uop.pc) begin
      fail($sformatf("cycle %0d lane %0d: duplicated uop at %h (trace position %0d expects %h)",
                     cycle, lane, got.pc, position, expect_pc));
      return;
    end
    for (int ahead = 1; ahead <= 16 && position + ahead < trace.size(); ahead++) begin
      if (trace[position+ahead] == got.pc) begin
        fail($sformatf("cycle %0d lane %0d: lost uop, expected %h at trace position %0d, seen %h (position +%0d)",
                       cycle, lane, expect_pc, position, got.pc, ahead));
        return;
      end
    end
    fail($sformatf("cycle %0d lane %0d: stray uop at %h, expected %h at trace position %0d",
                   cycle, lane, got.pc, expect_pc, position));
  endfunction

  function automatic void handle_uop(uop_t got, int lane);
    /*verilator no_inline_task*/
    if (verbose) $display("cycle %0d: lane %0d %s", cycle, lane, describe(got));
    if ($isunknown(got)) begin
      fail($sformatf("cycle %0d lane %0d: valid uop has unknown bits: %p", cycle, lane, got));
      return;
    end
    case (mode)
      MODE_DONE, MODE_SETTLING: ;
      MODE_TRAP:
        fail($sformatf("cycle %0d lane %0d: uop at %h delivered after a trap uop and before the redirect",
                       cycle, lane, got.pc));
      MODE_WRONG_PATH: begin
        if (wrong_path_trap)
          fail($sformatf("cycle %0d lane %0d: wrong-path uop at %h follows a trap uop", cycle, lane, got.pc));
        else if (got.pc != expect_pc)
          fail($sformatf("cycle %0d lane %0d: wrong-path uop at %h breaks continuity, expected %h",
                         cycle, lane, got.pc, expect_pc));
        else if (got.trap) wrong_path_trap = 1;
        else expect_pc = successor(got);
      end
      MODE_TARGET_FAULT: begin
        uop_t expected = '0;
        string diff;
        inflight_t entry;
        cycle_correct_lanes++;
        expected.pc = fault_target;
        expected.op = OP_TRAP;
        expected.trap = 1'b1;
        expected.trap_cause = fault_cause;
        expected.tval = fault_target;
        if (!kh_ref_pkg::compare_uop(got, expected, diff)) begin
          fail($sformatf("cycle %0d lane %0d: target-fault trap uop differs: %s\n  seen     %s\n  expected %s",
                         cycle, lane, diff, describe(got), describe(expected)));
          return;
        end
        target_fault_seen[fault_cause == CAUSE_FETCH_PAGE ? TARGET_FAULT_PAGE : TARGET_FAULT_ACCESS]++;
        trap_count[fault_cause]++;
        entry.position = -1;
        entry.uop = got;
        entry.due = cycle + commit_latency;
        entry.wait_redirect = 0;
        entry.trap = 1;
        entry.flush_after = 0;
        commit_queue.push_back(entry);
        after_redirect = 0;
        mode = MODE_TRAP;
      end
      default: begin
        if (got.pc != expect_pc) report_out_of_order(got, lane);
        else begin
          cycle_correct_lanes++;
          check_correct_path(got, lane);
        end
      end
    endcase
  endfunction

  // Commit due uops in order and pick the flushes that follow a commit
  function automatic void commit_step(output bit index_valid, output logic [FTQ_INDEX_WIDTH-1:0] index);
    /*verilator no_inline_task*/
    index_valid = 0;
    index = '0;
    while (commit_queue.size() > 0 && commit_queue[0].due <= cycle && !commit_queue[0].wait_redirect) begin
      inflight_t entry = commit_queue.pop_front();
      last_progress = cycle;
      if (entry.trap) begin
        if (entry.position < 0) begin
          restart_at(resume_position);
          choose_flush(restart_target(), trap_cache_flush != 0);
        end else if (entry.uop.trap_cause == CAUSE_ILLEGAL) begin
          committed_position = entry.position + 1;
          committed_uops++;
          restart_at(entry.position + 1);
          if (mode != MODE_DONE) choose_flush(trace[position], trap_cache_flush != 0);
        end else begin
          repair(entry.uop.pc);
          restart_at(entry.position);
          choose_flush(trace[position], trap_cache_flush != 0);
        end
        commit_queue.delete();
        return;
      end
      if (have_previous && entry.uop.ftq_index != previous_ftq_index) begin
        index_valid = 1;
        index = entry.uop.ftq_index - 1'b1;
      end
      if (entry.uop.last_in_block) begin
        index_valid = 1;
        index = entry.uop.ftq_index;
      end
      have_previous = 1;
      previous_ftq_index = entry.uop.ftq_index;
      committed_position = entry.position + 1;
      committed_uops++;

      // Flush that ends a pass of a replayed trace, with cache_flush as for a trap entry
      if (entry.flush_after) begin
        commit_queue.delete();
        restart_at(entry.position + 1);
        choose_flush(trace[position], 1'b1);
        return;
      end
      if (random_redirect_after(entry)) return;
    end
  endfunction

  // Random flush, flush pair or target fault right after one committed uop
  function automatic bit random_redirect_after(inflight_t youngest);
    /*verilator no_inline_task*/
    if (!(mode inside {MODE_NORMAL, MODE_DONE})) return 0;
    if (youngest.position + 1 >= trace.size()) return 0;
    if ($urandom_range(999, 0) < flush_permille) begin
      commit_queue.delete();
      restart_at(youngest.position + 1);
      choose_flush(trace[position], 1'($urandom));
      return 1;
    end
    if ($urandom_range(999, 0) < flush_pair_permille) begin
      commit_queue.delete();
      mode = MODE_SETTLING;
      mispredict_pending = 0;
      second_flush_pending = 1;
      second_flush_position = youngest.position + 1;
      choose_flush(trace[$urandom_range(trace.size() - 1, 0)], 1'b0);
      return 1;
    end
    if (flush_triple_permille != 0 && $urandom_range(999, 0) < flush_triple_permille) begin
      commit_queue.delete();
      mode = MODE_SETTLING;
      mispredict_pending = 0;
      second_flush_pending = 1;
      decoy_flushes_left = 1;
      second_flush_position = youngest.position + 1;
      choose_flush(trace[$urandom_range(trace.size() - 1, 0)], 1'b0);
      return 1;
    end
    if ($urandom_range(999, 0) < target_fault_permille) begin
      commit_queue.delete();
      resume_position = youngest.position + 1;
      fault_cause = $urandom_range(1, 0) ? CAUSE_FETCH_PAGE : CAUSE_FETCH_ACCESS;
      fault_target = random_fault_target(fault_cause == CAUSE_FETCH_PAGE);
      mode = MODE_TARGET_FAULT;
      mispredict_pending = 0;
      after_redirect = 1;
      choose_flush(fault_target, 1'b0,
                   fault_cause == CAUSE_FETCH_PAGE ? TARGET_FAULT_PAGE : TARGET_FAULT_ACCESS);
      return 1;
    end
    return 0;
  endfunction

  function automatic logic [PC_WIDTH-1:0] random_fault_target(bit non_canonical);
    /*verilator no_inline_task*/
    logic [63:0] value = {$urandom, $urandom};
    logic [PC_WIDTH-1:0] target = {value[PC_WIDTH-1:1], 1'b0};
    if (non_canonical) target[PC_WIDTH-1] = ~target[PC_WIDTH-2];
    return target;
  endfunction

  function automatic logic [PC_WIDTH-1:0] restart_target();
    /*verilator no_inline_task*/
    return (position < trace.size()) ? trace[position] : trace[trace.size()-1];
  endfunction

  // Redirect in the first cycle after reset
  task automatic preset_first_cycle_flush();
    backend_redirect_t payload = '0;
    payload.kind = REDIRECT_FLUSH;
    payload.target = trace[0];
    payload.cache_flush = 1'b1;
    redirect = payload;
    redirect_valid = 1'b1;
    rename_ready = 1'b1;
    commit_valid = 1'b1;
    commit_ftq_index = FTQ_INDEX_WIDTH'($urandom);
    restart_at(0);
    flush_count++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_queue.delete();
      cycle = 0;
      last_progress = 0;
      committed_position = 0;
      have_previous = 0;
      have_sent_index = 0;
      have_last = 0;
      second_flush_pending = 0;
      decoy_flushes_left = 0;
      rename_plan.delete();
      commit_plan.delete();
      stall_left = 0;
      rename_stall_asked = 0;
      done = 0;
      restart_at(0);
      after_redirect = 0;
      target_fault_active = 0;
      rename_ready <= 1'b0;
      redirect_valid <= 1'b0;
      redirect <= '0;
      commit_valid <= 1'b0;
      commit_ftq_index <= '0;
    end else begin
      bit index_valid;
      logic [FTQ_INDEX_WIDTH-1:0] index;
      cycle++;
      run_cycles++;
      redirect_next = 0;
      cycle_correct_lanes = 0;
      cycle_redirect = redirect_valid;
      cycle_waits_redirect = mode inside {MODE_WRONG_PATH, MODE_TRAP, MODE_SETTLING};
      cycle_after_last = mode == MODE_DONE;

      // Lanes taken with a redirect belong to the old path
      if (rename_ready && !redirect_valid) begin
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (rename_valid[lane] && error_count == 0) handle_uop(rename_uop[lane], lane);
        end
      end

      // Second flush of a pair
      if (second_flush_pending && decoy_flushes_left > 0) begin
        decoy_flushes_left--;
        choose_flush(trace[$urandom_range(trace.size() - 1, 0)], 1'b0);
      end else if (second_flush_pending) begin
        second_flush_pending = 0;
        restart_at(second_flush_position);
        choose_flush(restart_target(), 1'b0);
      end

      commit_step(index_valid, index);

      // Flush that the test asked for, restarting at the oldest uncommitted instruction
      if (!redirect_next && directed_flush_pending && mode inside {MODE_NORMAL, MODE_WRONG_PATH, MODE_TRAP}
          && committed_position < trace.size()) begin
        directed_flush_pending = 0;
        directed_flush_cycle = cycle;
        commit_queue.delete();
        restart_at(committed_position);
        choose_flush(trace[position], directed_flush_cache);
        directed_flushes++;
        if (flush_patches.size() > 0) apply_patches(flush_patches, 1'b0);
      end

      // Mispredict, some cycles after the wrong successor
      if (!redirect_next && mispredict_pending && cycle >= mispredict_cycle) begin
        redirect_next = 1;
        redirect_payload = mispredict_redirect;
        mispredict_count++;
        if (verbose) $display("cycle %0d: mispredict at %h to %h", cycle, mispredict_redirect.pc, mispredict_redirect.target);
        mispredict_offset_seen[mispredict_redirect.pc[WINDOW_OFFSET_WIDTH-1:1]]++;
        foreach (commit_queue[i]) commit_queue[i].wait_redirect = 0;
        restart_at(mispredict_position);
      end

      if (committed_position >= trace.size()) done = 1;
      if (cycle - last_progress > watchdog_cycles && !done) begin
        fail($sformatf("watchdog: no commit for %0d cycles, trace position %0d of %0d expects %h (mode %s)",
                       watchdog_cycles, committed_position, trace.size(), expect_pc, mode.name()));
        last_progress = cycle;
      end

      // Hand the cycle to the accounting probe before any output changes
      -> cycle_sampled;

      // Old uops of rewritten code are acceptable only up to the next redirect
      if (redirect_next && stale_armed) begin
        stale_uop.delete();
        stale_armed = 0;
      end

      // Drive the next cycle
      redirect_valid <= redirect_next;
      if (redirect_next) redirect <= redirect_payload;
      else redirect <= backend_redirect_t'({$urandom, $urandom, $urandom, $urandom});
      // A repeated index is legal; the knob leaves it out for diagnosis only
      if (index_valid && commit_skip_repeat && have_sent_index && index == last_sent_index) index_valid = 0;
      if (index_valid) begin
        have_sent_index = 1;
        last_sent_index = index;
      end
      // A planned update replaces this cycle's own, which a later update covers
      if (commit_plan.size() > 0) begin
        automatic commit_plan_t planned = commit_plan.pop_front();
        if (planned.replace) begin
          index_valid = planned.valid;
          index = planned.index;
          planned_commits++;
        end
      end
      if (verbose && index_valid) $display("cycle %0d: commit index %0d", cycle, index);
      commit_valid <= index_valid;
      commit_ftq_index <= index_valid ? index : FTQ_INDEX_WIDTH'($urandom);

      // Rename ready from a test's plan first, then from a stall that a test asked for, then random
      // stalls. A stall that was asked for or is under way waits while a plan runs.
      if (rename_plan.size() > 0) begin
        rename_ready <= rename_plan.pop_front();
      end else if (rename_stall_asked > 0) begin
        if (rename_stall_asked - 1 > stall_left) stall_left = rename_stall_asked - 1;
        rename_stall_asked = 0;
        rename_ready <= 1'b0;
      end else if (stall_left > 0) begin
        stall_left--;
        rename_ready <= 1'b0;
      end else if ($urandom_range(99, 0) < rename_stall_percent) begin
        if ($urandom_range(99, 0) < rename_burst_percent) stall_left = $urandom_range(40, 5);
        rename_ready <= 1'b0;
      end else begin
        rename_ready <= 1'b1;
      end
    end
  end

endmodule
