// History repair unit testbench

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;

  localparam int unsigned REPEATS = 6;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned CYCLE_LIMIT = 200000;

  // Where X lies against the slots
  typedef enum int unsigned {
    X_FIRST,
    X_AT_SLOT0,
    X_BETWEEN,
    X_AT_SLOT1,
    X_LAST
  } placement_e;

  typedef enum int unsigned {
    REDIRECT_BACKEND,
    REDIRECT_DECODER,
    REDIRECT_BACKEND_FLUSH
  } source_e;

  logic clk;
  logic rst_n;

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
      .safety_ftq_restart_valid         (1'b0),
      .safety_ftq_safe_state            (1'b0),
      .fetch_ftq_idle                   (1'b0),
      .deliver_ftq_resume               ('0),
      .bpu_ftq_trainable_p3             (1'b1),
      .safety_ftq_retired_ways          ('0),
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

  // Form the block valid as the router does, outside safe state
  assign ftq_fetch_valid = ftq_fetch_queue_valid || (bpu_ftq_write_valid_p3 && ftq_fetch_bypass_open);

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) begin
      $error("cycle watchdog expired after %0d cycles", CYCLE_LIMIT);
      $display("TEST FAILED");
      $finish;
    end
  end

  int unsigned checks;
  int unsigned failures;
  int unsigned cases;

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s", message);
  endfunction

  // Reference history, newest bit first, built from the repair rule alone
  typedef bit reference_history_t[$];

  function automatic reference_history_t history_from(ghist_t ghist);
    reference_history_t history;
    for (int unsigned position = 0; position < GHIST_LENGTH; position++) begin
      history.push_back(ghist[position]);
    end
    return history;
  endfunction

  function automatic reference_history_t history_push(reference_history_t history, bit outcome);
    history.push_front(outcome);
    void'(history.pop_back());
    return history;
  endfunction

  function automatic bit [15:0] reference_fold(reference_history_t history, int unsigned length,
                                               int unsigned width);
    bit [15:0] folded = '0;
    for (int unsigned position = 0; position < length; position++) begin
      folded[position%width] = folded[position%width] ^ history[position];
    end
    return folded;
  endfunction

  // Random wide values
  function automatic ghist_t random_history();
    ghist_t history;
    for (int unsigned word = 0; word < (GHIST_LENGTH + 31) / 32; word++) begin
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < GHIST_LENGTH) history[word*32+bit_index] = $urandom_range(1);
      end
    end
    return history;
  endfunction

  function automatic logic [PC_WIDTH-1:0] random_window();
    logic [PC_WIDTH-1:0] pc;
    pc = {$urandom, $urandom};
    pc[WINDOW_OFFSET_WIDTH-1:0] = '0;
    return pc;
  endfunction

  // Drive idle inputs
  task automatic idle_inputs();
    be_ftq_redirect_valid      <= 1'b0;
    be_ftq_redirect            <= '0;
    be_ftq_commit_valid        <= 1'b0;
    be_ftq_commit_index        <= '0;
    deliver_ftq_redirect_valid <= 1'b0;
    deliver_ftq_redirect       <= '0;
    bpu_ftq_write_valid_p3     <= 1'b0;
    bpu_ftq_block_p3           <= '0;
    bpu_ftq_meta_p3            <= '0;
  endtask

  // Run one redirect at X against one block
  task automatic run_case(int unsigned slot_count, bit [1:0] slot_taken, placement_e placement,
                          bit x_branch, cfi_kind_e x_other_kind, bit x_compressed, bit x_taken,
                          source_e source);
    logic [PC_WIDTH-1:0] window;
    int unsigned start;
    int unsigned position[2];
    int unsigned x_position;
    int unsigned last;
    logic [PC_WIDTH-1:0] start_pc;
    logic [PC_WIDTH-1:0] x_pc;
    ghist_t checkpoint;
    ras_checkpoint_t ras_checkpoint;
    ftq_block_t block;
    bpu_meta_t meta;
    int unsigned slots_before;
    reference_history_t expected;
    logic [FTQ_INDEX_WIDTH-1:0] entry;
    cfi_kind_e x_kind;
    string name;

    // Place the slots and X inside the block, which spans positions start to start + 15
    window = random_window();
    start  = $urandom_range(15);
    start_pc = window + PC_WIDTH'(2 * start);
    position[0] = start + 1 + $urandom_range(3);
    position[1] = position[0] + 2 + $urandom_range(4);
    last = start + 15;
    case (placement)
      X_FIRST:    x_position = $urandom_range((slot_count == 0) ? last : position[0] - 1, start);
      X_AT_SLOT0: x_position = position[0];
      X_BETWEEN:  x_position = $urandom_range(position[1] - 1, position[0] + 1);
      X_AT_SLOT1: x_position = position[1];
      default:    x_position = $urandom_range(last, position[slot_count-1] + 1);
    endcase
    x_pc = window + PC_WIDTH'(2 * x_position);
    x_kind = x_branch ? CFI_BRANCH : x_other_kind;

    // Build the block and its checkpoints
    block = '0;
    block.start_pc = start_pc;
    block.end_pc = window + PC_WIDTH'(2 * (start + 16));
    block.end_kind = END_WINDOW;
    block.next_pc = block.end_pc;
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      block.branch_valid[slot]  = 1'b1;
      block.branch_offset[slot] = BLOCK_HALFWORD_WIDTH'(position[slot]);
      block.branch_taken[slot]  = slot_taken[slot];
    end
    checkpoint = random_history();
    ras_checkpoint = {$urandom, $urandom};
    meta = '0;
    meta.ghist = checkpoint;
    meta.ras = ras_checkpoint;

    // Count the slots before X from the placement
    case (placement)
      X_FIRST, X_AT_SLOT0: slots_before = 0;
      X_BETWEEN, X_AT_SLOT1: slots_before = 1;
      default: slots_before = slot_count;
    endcase

    // Apply the rule to the reference history
    expected = history_from(checkpoint);
    for (int unsigned slot = 0; slot < slots_before; slot++) begin
      expected = history_push(expected, 1'b0);
    end
    if (source == REDIRECT_BACKEND && x_branch && slots_before < 2) begin
      expected = history_push(expected, x_taken);
    end

    // Write the block and let the router take it
    @(posedge clk);
    while (!ftq_bpu_ready) @(posedge clk);
    entry = u_ftq.enqueue_ptr[FTQ_INDEX_WIDTH-1:0];
    bpu_ftq_write_valid_p3 <= 1'b1;
    bpu_ftq_block_p3 <= block;
    bpu_ftq_meta_p3 <= meta;
    @(posedge clk);
    bpu_ftq_write_valid_p3 <= 1'b0;
    while (!(ftq_fetch_valid && ftq_fetch_index == entry)) @(posedge clk);
    @(posedge clk);

    // Redirect at X, and commit the entry in the same cycle
    be_ftq_commit_valid <= 1'b1;
    be_ftq_commit_index <= entry;
    if (source == REDIRECT_DECODER) begin
      deliver_ftq_redirect_valid <= 1'b1;
      deliver_ftq_redirect.ftq_index <= entry;
      deliver_ftq_redirect.pc <= x_pc;
      deliver_ftq_redirect.target <= random_window();
      deliver_ftq_redirect.retry <= 1'b0;
    end else begin
      be_ftq_redirect_valid <= 1'b1;
      be_ftq_redirect.kind <= (source == REDIRECT_BACKEND_FLUSH) ? REDIRECT_FLUSH
                                                                 : REDIRECT_MISPREDICT;
      be_ftq_redirect.ftq_index <= entry;
      be_ftq_redirect.pc <= x_pc;
      be_ftq_redirect.compressed <= x_compressed;
      be_ftq_redirect.cfi <= x_kind;
      be_ftq_redirect.taken <= x_taken;
      be_ftq_redirect.target <= random_window();
      be_ftq_redirect.target_fault <= TARGET_FAULT_NONE;
    end
    #1;

    // Compare the whole history and every table's folds
    $sformat(name, "slots %0d taken %b X %s %s compressed %0b taken %0b source %s", slot_count,
             slot_taken, placement.name(), x_kind.name(), x_compressed, x_taken, source.name());
    checks++;
    if (!ftq_bpu_restart_valid) fail({name, ": no restart"});

    // Read the repair from the FTQ's register in the next cycle
    @(posedge clk);
    idle_inputs();
    #1;
    if (source == REDIRECT_BACKEND_FLUSH) begin
      if (ftq_bpu_repair.restore) fail({name, ": a flush restores a checkpoint"});
    end else begin
      bit history_ok = 1'b1;
      if (!ftq_bpu_repair.restore) fail({name, ": no restore"});
      for (int unsigned position_index = 0; position_index < GHIST_LENGTH; position_index++) begin
        if (ftq_bpu_repair.ghist[position_index] != expected[position_index]) history_ok = 1'b0;
      end
      if (!history_ok) begin
        fail($sformatf("%s: history %h, checkpoint %h", name, ftq_bpu_repair.ghist, checkpoint));
      end
      for (int unsigned table_index = 0; table_index < TAGE_TABLES; table_index++) begin
        int unsigned length = kh_ref_pkg::tagged_history_length(table_index + 1);
        int unsigned widths[3] = '{TAGE_INDEX_WIDTH, TAGE_TAG_WIDTH, TAGE_TAG_WIDTH - 1};
        foreach (widths[width_index]) begin
          checks++;
          if (ghist_fold(ftq_bpu_repair.ghist, length, widths[width_index]) !=
              reference_fold(expected, length, widths[width_index])) begin
            fail($sformatf("%s: fold of %0d bits to %0d differs", name, length,
                           widths[width_index]));
          end
        end
      end
      checks++;
      if (ghist_fold(ftq_bpu_repair.ghist, ITC_HISTORY_LENGTH, ITC_INDEX_WIDTH) !=
          reference_fold(expected, ITC_HISTORY_LENGTH, ITC_INDEX_WIDTH)) begin
        fail({name, ": ITC fold differs"});
      end

      // Check the return-stack restore
      checks++;
      if (ftq_bpu_repair.ras.checkpoint != ras_checkpoint) fail({name, ": wrong stack checkpoint"});
      if (source == REDIRECT_BACKEND) begin
        bit push_expected = x_kind == CFI_CALL || x_kind == CFI_CALL_INDIRECT;
        bit pop_expected = x_kind == CFI_RETURN;
        if (ftq_bpu_repair.ras.push != push_expected || ftq_bpu_repair.ras.pop != pop_expected) begin
          fail({name, ": wrong push or pop"});
        end
        if (push_expected &&
            ftq_bpu_repair.ras.push_address != x_pc + (x_compressed ? 2 : 4)) begin
          fail($sformatf("%s: push address %h for X at %h", name,
                         ftq_bpu_repair.ras.push_address, x_pc));
        end
      end else if (ftq_bpu_repair.ras.push || ftq_bpu_repair.ras.pop) begin
        fail({name, ": decoder redirect pushes or pops"});
      end
    end
    cases++;

    @(posedge clk);
    idle_inputs();
  endtask

  // Run every combination
  initial begin
    static cfi_kind_e other_kinds[5] = '{CFI_JUMP, CFI_CALL, CFI_INDIRECT, CFI_CALL_INDIRECT, CFI_RETURN};
    placement_e placements[$];

    checks = 0;
    failures = 0;
    cases = 0;
    rst_n = 1'b0;
    fetch_ftq_ready = 1'b1;
    idle_inputs();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("history_repair: reset released");

    for (int unsigned source = 0; source < 3; source++) begin
      source_e source_name;
      for (int unsigned slot_count = 0; slot_count <= 2; slot_count++) begin
        placements.delete();
        placements.push_back(X_FIRST);
        if (slot_count >= 1) placements.push_back(X_AT_SLOT0);
        if (slot_count == 2) placements.push_back(X_BETWEEN);
        if (slot_count == 2) placements.push_back(X_AT_SLOT1);
        if (slot_count >= 1) placements.push_back(X_LAST);
        for (int unsigned taken_pattern = 0; taken_pattern < (1 << slot_count); taken_pattern++) begin
          foreach (placements[placement_index]) begin
            for (int unsigned x_branch = 0; x_branch < 2; x_branch++) begin
              for (int unsigned x_taken = 0; x_taken < 2; x_taken++) begin
                for (int unsigned repeat_index = 0; repeat_index < REPEATS; repeat_index++) begin
                  run_case(slot_count, 2'(taken_pattern), placements[placement_index],
                           x_branch[0], other_kinds[$urandom_range(4)], $urandom_range(1),
                           x_taken[0], source_e'(source));
                end
              end
            end
          end
        end
      end
      source_name = source_e'(source);
      $display("history_repair: source %s done, %0d cases, %0d failures", source_name.name(), cases,
               failures);
    end

    $display("history_repair: %0d cases, %0d checks, %0d failures", cases, checks, failures);
    if (failures == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
