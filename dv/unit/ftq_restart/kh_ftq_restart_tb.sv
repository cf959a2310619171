// FTQ restart and safe-state unit testbench

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;

  localparam int unsigned RUN_CYCLES = 40000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned POINTER_MASK = 2 * FTQ_DEPTH - 1;

  logic                                    clk;
  logic                                    rst_n;

  logic                                    safety_ftq_restart_valid;
  logic                                    safety_ftq_safe_state;
  logic                                    fetch_ftq_idle;
  resume_point_t                           deliver_ftq_resume;
  logic                                    bpu_ftq_trainable_p3;
  retire_mask_t                            safety_ftq_retired_ways;
  logic                                    be_ftq_redirect_valid;
  backend_redirect_t                       be_ftq_redirect;
  logic                                    be_ftq_commit_valid;
  logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index;
  logic                                    deliver_ftq_redirect_valid;
  decoder_redirect_t                       deliver_ftq_redirect;
  logic                                    bpu_ftq_write_valid_p3;
  ftq_block_t                              bpu_ftq_block_p3;
  bpu_meta_t                               bpu_ftq_meta_p3;
  logic                                    ftq_bpu_ready;
  logic                                    ftq_bpu_restart_valid;
  bpu_restart_t                            ftq_bpu_restart;
  bpu_repair_t                             ftq_bpu_repair;
  logic                                    ftq_bpu_btb_update_valid;
  btb_update_t                             ftq_bpu_btb_update;
  logic                                    ftq_bpu_bimodal_update_valid;
  bimodal_update_t                         ftq_bpu_bimodal_update;
  logic              [    TAGE_TABLES-1:0] ftq_bpu_tage_update_valid;
  tage_update_t      [    TAGE_TABLES-1:0] ftq_bpu_tage_update;
  logic                                    ftq_bpu_itc_update_valid;
  itc_update_t                             ftq_bpu_itc_update;
  logic                                    ftq_fetch_queue_valid;
  ftq_block_t                              ftq_fetch_queue_block;
  logic              [FTQ_INDEX_WIDTH-1:0] ftq_fetch_index;
  logic                                    ftq_fetch_bypass_open;
  logic                                    ftq_fetch_valid;
  logic                                    fetch_ftq_ready;
  squash_t                                 ftq_squash;

  kh_ftq u_ftq (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .safety_ftq_restart_valid         (safety_ftq_restart_valid),
      .safety_ftq_safe_state            (safety_ftq_safe_state),
      .fetch_ftq_idle                   (fetch_ftq_idle),
      .deliver_ftq_resume               (deliver_ftq_resume),
      .bpu_ftq_trainable_p3             (bpu_ftq_trainable_p3),
      .safety_ftq_retired_ways          (safety_ftq_retired_ways),
      .be_ftq_redirect_valid            (be_ftq_redirect_valid),
      .be_ftq_redirect                  (be_ftq_redirect),
      .be_ftq_commit_valid              (be_ftq_commit_valid),
      .be_ftq_commit_index              (be_ftq_commit_index),
      .deliver_ftq_redirect_valid       (deliver_ftq_redirect_valid),
      .deliver_ftq_redirect             (deliver_ftq_redirect),
      .deliver_ftq_redirect_source_valid(1'b0),
      .deliver_ftq_redirect_source      ('0),
      .bpu_ftq_write_valid_p3           (bpu_ftq_write_valid_p3),
      .bpu_ftq_block_p3                 (bpu_ftq_block_p3),
      .bpu_ftq_meta_p3                  (bpu_ftq_meta_p3),
      .ftq_bpu_ready                    (ftq_bpu_ready),
      .ftq_bpu_restart_valid            (ftq_bpu_restart_valid),
      .ftq_bpu_restart                  (ftq_bpu_restart),
      .ftq_bpu_repair                   (ftq_bpu_repair),
      .ftq_bpu_btb_update_valid         (ftq_bpu_btb_update_valid),
      .ftq_bpu_btb_update               (ftq_bpu_btb_update),
      .bpu_ftq_btb_update_ready         (1'b1),
      .ftq_bpu_bimodal_update_valid     (ftq_bpu_bimodal_update_valid),
      .ftq_bpu_bimodal_update           (ftq_bpu_bimodal_update),
      .bpu_ftq_bimodal_update_ready     (1'b1),
      .ftq_bpu_tage_update_valid        (ftq_bpu_tage_update_valid),
      .ftq_bpu_tage_update              (ftq_bpu_tage_update),
      .bpu_ftq_tage_update_ready        ('1),
      .ftq_bpu_itc_update_valid         (ftq_bpu_itc_update_valid),
      .ftq_bpu_itc_update               (ftq_bpu_itc_update),
      .bpu_ftq_itc_update_ready         (1'b1),
      .ftq_fetch_queue_valid            (ftq_fetch_queue_valid),
      .ftq_fetch_queue_block            (ftq_fetch_queue_block),
      .ftq_fetch_index                  (ftq_fetch_index),
      .fetch_ftq_ready                  (fetch_ftq_ready),
      .ftq_fetch_bypass_open            (ftq_fetch_bypass_open),
      .ftq_squash                       (ftq_squash)
  );

  // Form the block valid as the router does: the queue, or P3's block through the write bypass
  assign ftq_fetch_valid = ftq_fetch_queue_valid ||
      (bpu_ftq_write_valid_p3 && ftq_fetch_bypass_open && !safety_ftq_safe_state);

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned checks;
  int unsigned failures;

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s", message);
  endfunction

  function automatic void expect_equal(string name, longint unsigned seen,
                                       longint unsigned expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: seen %0h, expected %0h", name, seen, expected));
  endfunction

  // Reference queue: absolute entry numbers, index = number modulo the depth
  int unsigned model_enqueue;
  int unsigned model_route;
  int unsigned model_commit;
  bit model_mispredict_valid;
  bit model_first_after_restart;
  bit model_fetch_clear;
  bit model_restart_due;
  bit model_squash_due;
  logic [PC_WIDTH-1:0] model_squash_target;
  logic [PC_WIDTH-1:0] model_restart_pc;
  target_fault_e model_restart_fault;
  int unsigned halted_restarts;
  int unsigned model_mispredict_index;
  target_fault_e model_backend_fault;
  bit [FTQ_DEPTH-1:0] model_allowed;
  bit [FTQ_DEPTH-1:0] model_trainable;

  function automatic int unsigned index_of(int unsigned number);
    return number % FTQ_DEPTH;
  endfunction

  function automatic int unsigned offset_from_commit(int unsigned index);
    return (index + FTQ_DEPTH - index_of(model_commit)) % FTQ_DEPTH;
  endfunction

  // Phase knobs
  int unsigned write_percent;
  int unsigned pop_percent;
  int unsigned commit_percent;
  int unsigned idle_percent;
  int unsigned redirect_percent;
  bit phase_safe;

  // Counters of the cases met
  int unsigned restarts, restart_keeps, restart_mispredict_keeps, restart_none, restart_faults;
  int unsigned restart_with_decoder, restart_with_backend, reserved_writes, untrainable_skips;
  int unsigned trained;

  function automatic logic [PC_WIDTH-1:0] random_pc();
    logic [PC_WIDTH-1:0] pc;
    pc = {$urandom, $urandom};
    pc[0] = 1'b0;
    return pc;
  endfunction

  // Drive one cycle of random inputs that keep the port rules
  task automatic drive_inputs();
    int unsigned routed;
    int unsigned choice;
    routed = model_route - model_commit;

    bpu_ftq_write_valid_p3 = $urandom_range(99) < write_percent;
    bpu_ftq_block_p3 = '0;
    bpu_ftq_block_p3.start_pc = random_pc();
    bpu_ftq_meta_p3 = '0;
    bpu_ftq_meta_p3.ras = {$urandom, $urandom};
    bpu_ftq_trainable_p3 = $urandom_range(3) != 0;
    fetch_ftq_ready = $urandom_range(99) < pop_percent;
    // Fetch stays idle after a squash and while it takes no block, as its port rules require
    fetch_ftq_idle = model_fetch_clear || $urandom_range(99) < idle_percent;
    safety_ftq_safe_state = phase_safe;

    be_ftq_commit_valid = routed > 0 && $urandom_range(99) < commit_percent;
    be_ftq_commit_index =
        FTQ_INDEX_WIDTH'(model_commit + $urandom_range(routed > 0 ? routed - 1 : 0));

    be_ftq_redirect_valid = 1'b0;
    be_ftq_redirect = '0;
    deliver_ftq_redirect_valid = 1'b0;
    deliver_ftq_redirect = '0;
    safety_ftq_restart_valid = 1'b0;

    // Resume point: an entry in the routed range, the youngest routed entry, one already committed,
    // or none. The youngest keeps every entry, which lets a full queue meet a restart.
    deliver_ftq_resume = '0;
    deliver_ftq_resume.pc = random_pc();
    choice = $urandom_range(4);
    if (choice == 0 && routed > 0) begin
      deliver_ftq_resume.entry_valid = 1'b1;
      deliver_ftq_resume.entry = FTQ_INDEX_WIDTH'(model_commit + $urandom_range(routed - 1));
    end else if (choice == 4 && routed > 0) begin
      deliver_ftq_resume.entry_valid = 1'b1;
      deliver_ftq_resume.entry = FTQ_INDEX_WIDTH'(model_commit + routed - 1);
    end else if (choice == 1 && model_commit > 0) begin
      deliver_ftq_resume.entry_valid = 1'b1;
      deliver_ftq_resume.entry = FTQ_INDEX_WIDTH'(model_commit - 1);
    end

    // Redirects, alone or together in one cycle
    if ($urandom_range(99) < redirect_percent) begin
      bit backend = $urandom_range(2) == 0;
      bit restart = $urandom_range(1) == 0;
      bit decoder = $urandom_range(2) == 0;
      if (routed == 0) decoder = 1'b0;
      if (backend) begin
        be_ftq_redirect_valid = 1'b1;
        be_ftq_redirect.kind = (routed > 0 && $urandom_range(3) != 0) ? REDIRECT_MISPREDICT :
            REDIRECT_FLUSH;
        be_ftq_redirect.ftq_index =
            FTQ_INDEX_WIDTH'(model_commit + $urandom_range(routed > 0 ? routed - 1 : 0));
        be_ftq_redirect.pc = random_pc();
        be_ftq_redirect.cfi = cfi_kind_e'($urandom_range(1, 0));
        be_ftq_redirect.target = random_pc();
        be_ftq_redirect.target_fault = ($urandom_range(3) == 0) ?
            target_fault_e'($urandom_range(2, 1)) : TARGET_FAULT_NONE;
      end
      if (decoder) begin
        deliver_ftq_redirect_valid = 1'b1;
        deliver_ftq_redirect.ftq_index =
            FTQ_INDEX_WIDTH'(model_commit + $urandom_range(routed - 1));
        deliver_ftq_redirect.pc = random_pc();
        deliver_ftq_redirect.target = random_pc();
      end
      safety_ftq_restart_valid = restart;
    end
    deliver_ftq_resume.halted = $urandom_range(7) == 0;
  endtask

  // Check the combinational outputs and step the model over the clock edge
  task automatic check_and_step();
    bit squash, flush, mispredict, restart, decoder, write, pop, commit_accept, restart_taken;
    bit ready, keep_known, keep, bypass, own_squash;
    squash_t joined;
    int unsigned occupied, routed, keep_index, keep_offset, truncate_offset, commit_offset;
    int unsigned next_enqueue, next_route, next_commit;

    occupied = model_enqueue - model_commit;
    routed = model_route - model_commit;
    // A restart in a cycle in which delivery is halted is ignored
    restart_taken = safety_ftq_restart_valid && !deliver_ftq_resume.halted;
    if (safety_ftq_restart_valid && deliver_ftq_resume.halted) halted_restarts++;
    squash = be_ftq_redirect_valid || restart_taken || deliver_ftq_redirect_valid;
    flush = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_FLUSH;
    mispredict = be_ftq_redirect_valid && be_ftq_redirect.kind == REDIRECT_MISPREDICT;
    restart = !be_ftq_redirect_valid && restart_taken;
    decoder = !be_ftq_redirect_valid && !restart_taken && deliver_ftq_redirect_valid;

    // The restart PC of the last cycle's redirect of any kind, from the FTQ's registers
    if (model_squash_due) begin
      expect_equal("restart pc is the squash target", ftq_bpu_restart.pc, model_squash_target);
    end

    // The restart PC and the repair of the last cycle's restart, from the FTQ's registers
    if (model_restart_due) begin
      expect_equal("restart pc", ftq_bpu_restart.pc, model_restart_pc);
      expect_equal("restart sequential", ftq_bpu_restart.sequential, 1'b1);
      expect_equal("restart retry", ftq_bpu_restart.retry, 1'b0);
      expect_equal("restart target fault", ftq_bpu_restart.target_fault, model_restart_fault);
      expect_equal("restart restore", ftq_bpu_repair.restore, 1'b0);
    end

    // Ready: one block at a time in safe state, and the sixteenth entry only for the first block
    // after a restart. Fetch counts as idle from the last cycle, when it was idle and took no block
    // or a squash emptied it.
    if (safety_ftq_safe_state)
      ready = (occupied < FTQ_DEPTH - 1 || (model_first_after_restart && occupied < FTQ_DEPTH)) &&
          routed == occupied && model_fetch_clear;
    else ready = occupied < FTQ_DEPTH - 1;
    expect_equal("ready", ftq_bpu_ready, ready);
    write = bpu_ftq_write_valid_p3 && ready && !squash;
    // The router also takes a block in its write cycle when nothing else waits, outside safe state
    bypass = bpu_ftq_write_valid_p3 && ready && model_route == model_enqueue && !safety_ftq_safe_state;
    expect_equal("queue valid", ftq_fetch_queue_valid, model_route != model_enqueue);
    expect_equal("fetch valid", ftq_fetch_valid, model_route != model_enqueue || bypass);
    pop   = (model_route != model_enqueue || bypass) && fetch_ftq_ready && !squash;
    if (write && occupied == FTQ_DEPTH - 1) reserved_writes++;

    // Squash and restart outputs. The FTQ's squash carries the restart and the decoder redirect,
    // and each unit behind it puts the back end's redirect first.
    own_squash = restart_taken || deliver_ftq_redirect_valid;
    joined = squash_join(be_ftq_redirect_valid, be_ftq_redirect.target, ftq_squash);
    expect_equal("own squash valid", ftq_squash.valid, own_squash);
    expect_equal("squash valid", joined.valid, squash);
    expect_equal("restart valid", ftq_bpu_restart_valid, squash);
    if (own_squash) begin
      expect_equal("own squash from back end", ftq_squash.from_backend, 1'b0);
      expect_equal("own squash target", ftq_squash.target,
                   restart_taken ? deliver_ftq_resume.pc : deliver_ftq_redirect.target);
    end
    if (squash) begin
      expect_equal("squash from back end", joined.from_backend, be_ftq_redirect_valid);
      model_squash_target = joined.target;
    end
    if (be_ftq_redirect_valid) begin
      expect_equal("back-end target", joined.target, be_ftq_redirect.target);
    end
    if (restart) begin
      target_fault_e fault;
      fault = deliver_ftq_resume.entry_valid ? TARGET_FAULT_NONE : model_backend_fault;
      restarts++;
      if (fault != TARGET_FAULT_NONE) restart_faults++;
      if (deliver_ftq_redirect_valid) restart_with_decoder++;
      expect_equal("restart target", joined.target, deliver_ftq_resume.pc);
      model_restart_pc = deliver_ftq_resume.pc;
      model_restart_fault = fault;
    end
    model_restart_due = restart;
    model_squash_due = squash;
    if (be_ftq_redirect_valid && restart_taken) begin
      restart_with_backend++;
      expect_equal("back-end target wins", joined.target, be_ftq_redirect.target);
    end

    // Kept entry of a restart
    keep_known = deliver_ftq_resume.entry_valid || model_mispredict_valid;
    keep_index = deliver_ftq_resume.entry_valid ? deliver_ftq_resume.entry : model_mispredict_index;
    keep_offset = offset_from_commit(keep_index);
    keep = keep_known && keep_offset < routed;

    // Commit, limited by a redirect in the same cycle
    commit_offset = offset_from_commit(be_ftq_commit_index);
    if (mispredict) truncate_offset = offset_from_commit(be_ftq_redirect.ftq_index);
    else truncate_offset = offset_from_commit(deliver_ftq_redirect.ftq_index);
    commit_accept = be_ftq_commit_valid && commit_offset < routed;
    if (mispredict || decoder) commit_accept = commit_accept && commit_offset <= truncate_offset;
    if (restart) commit_accept = commit_accept && keep && commit_offset <= keep_offset;

    next_enqueue = model_enqueue + write;
    next_route   = model_route + pop;
    next_commit  = commit_accept ? model_commit + commit_offset + 1 : model_commit;
    if (flush) begin
      next_route  = model_enqueue;
      next_commit = model_enqueue;
    end else if (mispredict || decoder) begin
      next_enqueue = model_commit + truncate_offset + 1;
      next_route   = next_enqueue;
    end else if (restart) begin
      if (keep && deliver_ftq_resume.entry_valid) restart_keeps++;
      else if (keep) restart_mispredict_keeps++;
      else restart_none++;
      next_enqueue = keep ? model_commit + keep_offset + 1 : model_commit;
      next_route   = next_enqueue;
    end

    // Training: committed entries become trainable only with the allowed bit
    if (commit_accept) begin
      for (int unsigned offset = 0; offset <= commit_offset; offset++) begin
        int unsigned index = index_of(model_commit + offset);
        bit untrain = restart && keep && index == keep_index;
        model_trainable[index] = model_allowed[index] && !untrain;
        if (!model_trainable[index]) untrainable_skips++;
      end
    end
    if (restart && keep) model_allowed[keep_index] = 1'b0;
    if (write) begin
      model_allowed[index_of(model_enqueue)]   = bpu_ftq_trainable_p3;
      model_trainable[index_of(model_enqueue)] = 1'b0;
    end

    // Records kept by the FTQ
    if (flush) model_mispredict_valid = 1'b0;
    else if (mispredict) begin
      model_mispredict_valid = 1'b1;
      model_mispredict_index = be_ftq_redirect.ftq_index;
    end
    if (be_ftq_redirect_valid) model_backend_fault = be_ftq_redirect.target_fault;

    if (restart_taken) model_first_after_restart = 1'b1;
    else if (write) model_first_after_restart = 1'b0;
    model_fetch_clear = squash || (fetch_ftq_idle && !pop);

    model_enqueue = next_enqueue;
    model_route   = next_route;
    model_commit  = next_commit;
  endtask

  // Follow the train pointer, which reads one committed entry a cycle
  task automatic check_training();
    int unsigned index;
    if (u_ftq.train_active) begin
      index = u_ftq.train_index;
      checks++;
      if (u_ftq.train_take != model_trainable[index]) begin
        fail($sformatf(
             "entry %0d trained %0b, expected %0b", index, u_ftq.train_take, model_trainable[index]
             ));
      end
      if (u_ftq.train_take) trained++;
      model_trainable[index] = 1'b0;
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;
    model_enqueue = 0;
    model_route = 0;
    model_commit = 0;
    model_mispredict_valid = 1'b0;
    model_first_after_restart = 1'b0;
    model_fetch_clear = 1'b1;
    model_restart_due = 1'b0;
    model_squash_due = 1'b0;
    halted_restarts = 0;
    model_mispredict_index = 0;
    model_backend_fault = TARGET_FAULT_NONE;
    model_allowed = '0;
    model_trainable = '0;
    safety_ftq_retired_ways = '0;
    rst_n = 1'b0;
    write_percent = 50;
    pop_percent = 50;
    commit_percent = 20;
    idle_percent = 50;
    redirect_percent = 5;
    phase_safe = 1'b0;
    drive_inputs();
    safety_ftq_restart_valid = 1'b0;
    be_ftq_redirect_valid = 1'b0;
    deliver_ftq_redirect_valid = 1'b0;
    be_ftq_commit_valid = 1'b0;
    bpu_ftq_write_valid_p3 = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("ftq_restart: reset released");

    for (int unsigned cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      // Pick new knobs for each phase, with stalled commits in some
      if (cycle % PHASE_CYCLES == 0) begin
        phase_safe = $urandom_range(1);
        write_percent = $urandom_range(100, 30);
        pop_percent = $urandom_range(100, 20);
        commit_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(40, 5);
        idle_percent = $urandom_range(100, 10);
        redirect_percent = $urandom_range(8, 1);
        safety_ftq_retired_ways = retire_mask_t'($urandom);
        if (cycle % (10 * PHASE_CYCLES) == 0) begin
          $display("ftq_restart: cycle %0d, %0d checks, %0d restarts, %0d failures", cycle, checks,
                   restarts, failures);
        end
      end
      drive_inputs();
      #1;
      check_training();
      check_and_step();
      @(negedge clk);

      // Compare the pointers after the edge
      expect_equal("enqueue pointer", u_ftq.enqueue_ptr, model_enqueue & POINTER_MASK);
      expect_equal("route pointer", u_ftq.route_ptr, model_route & POINTER_MASK);
      expect_equal("commit pointer", u_ftq.commit_ptr, model_commit & POINTER_MASK);
      expect_equal("fetch valid", ftq_fetch_valid,
                   model_route != model_enqueue || (bpu_ftq_write_valid_p3 && ftq_bpu_ready &&
                   model_route == model_enqueue && !safety_ftq_safe_state));
    end

    $display("ftq_restart: %0d restarts: %0d keep the delivered entry, %0d the mispredict's, %0d none, %0d with a target fault", restarts, restart_keeps,
               restart_mispredict_keeps, restart_none, restart_faults);
    $display("ftq_restart: %0d restarts with a decoder redirect, %0d lost to a back-end redirect, %0d reserved-entry writes", restart_with_decoder, restart_with_backend, reserved_writes);
    $display("ftq_restart: %0d entries trained, %0d committed without training", trained,
             untrainable_skips);
    $display("ftq_restart: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks > 0 && restart_keeps > 0 && restart_mispredict_keeps > 0 &&
        restart_none > 0 && restart_faults > 0 && restart_with_decoder > 0 &&
        halted_restarts > 0 && restart_with_backend > 0 && reserved_writes > 0 && trained > 0 &&
        untrainable_skips > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
