// FTQ decoder-found transfer training testbench

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;

  localparam int unsigned ROUNDS = 40;
  localparam int unsigned WRITE_WAIT = 60;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned CYCLE_LIMIT = 100000;
  localparam int unsigned BLOCKS = 3;

  // Where the source's entry stands when the decoder redirect arrives
  typedef enum int unsigned {
    SOURCE_ROUTED,
    SOURCE_BEING_READ,
    SOURCE_COMMITTED
  } timing_e;

  logic clk;
  logic rst_n;

  logic                                    be_ftq_redirect_valid;
  backend_redirect_t                       be_ftq_redirect;
  logic                                    be_ftq_commit_valid;
  logic              [FTQ_INDEX_WIDTH-1:0] be_ftq_commit_index;
  logic                                    deliver_ftq_redirect_valid;
  decoder_redirect_t                       deliver_ftq_redirect;
  logic                                    deliver_ftq_redirect_source_valid;
  decoder_redirect_source_t                deliver_ftq_redirect_source;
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
      .deliver_ftq_redirect_source_valid(deliver_ftq_redirect_source_valid),
      .deliver_ftq_redirect_source      (deliver_ftq_redirect_source),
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
      .fetch_ftq_ready                  (1'b1),
      .ftq_fetch_bypass_open            (),
      .ftq_ucache_early_valid           (),
      .ftq_squash                       (ftq_squash)
  );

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

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%s", message);
  endfunction

  // Watch the BTB port for a way that holds the expected jump
  logic [BTB_SET_WIDTH-1:0] expected_set;
  btb_entry_t               expected_way;
  bit                       watching;
  bit                       seen;

  always @(posedge clk) begin
    if (rst_n && watching && ftq_bpu_btb_update_valid && ftq_bpu_btb_update.set == expected_set) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        if (ftq_bpu_btb_update.ways[way] == expected_way) seen = 1'b1;
      end
    end
  end

  function automatic logic [PC_WIDTH-1:0] random_window();
    logic [PC_WIDTH-1:0] pc;
    pc = {$urandom, $urandom};
    pc[WINDOW_OFFSET_WIDTH-1:0] = '0;
    return pc;
  endfunction

  // Drive idle inputs
  task automatic idle_inputs();
    be_ftq_redirect_valid            <= 1'b0;
    be_ftq_redirect                  <= '0;
    be_ftq_commit_valid              <= 1'b0;
    be_ftq_commit_index              <= '0;
    deliver_ftq_redirect_valid       <= 1'b0;
    deliver_ftq_redirect             <= '0;
    deliver_ftq_redirect_source_valid <= 1'b0;
    deliver_ftq_redirect_source      <= '0;
    bpu_ftq_write_valid_p3           <= 1'b0;
    bpu_ftq_block_p3                 <= '0;
    bpu_ftq_meta_p3                  <= '0;
  endtask

  // Empty the queue with a back-end flush
  task automatic flush_queue();
    be_ftq_redirect_valid   <= 1'b1;
    be_ftq_redirect.kind    <= REDIRECT_FLUSH;
    be_ftq_redirect.target  <= random_window();
    @(posedge clk);
    be_ftq_redirect_valid <= 1'b0;
    be_ftq_redirect       <= '0;
    repeat (4) @(posedge clk);
  endtask

  // Write sequential one-window blocks whose lookups read empty BTB sets and let the router take
  // them. The source jump ends the block before X's.
  task automatic run_round(timing_e timing);
    logic [PC_WIDTH-1:0] window;
    logic [PC_WIDTH-1:0] source_pc;
    logic [PC_WIDTH-1:0] source_window;
    logic [PC_WIDTH-1:0] target;
    logic [FTQ_INDEX_WIDTH-1:0] entry[BLOCKS];
    logic [FTQ_INDEX_WIDTH-1:0] source_entry;
    logic [FTQ_INDEX_WIDTH-1:0] x_entry;
    ftq_block_t block;
    bpu_meta_t meta;
    int unsigned source_block;
    int unsigned waited;

    flush_queue();
    window = random_window();
    #1;
    for (int unsigned index = 0; index < BLOCKS; index++) begin
      entry[index] = u_ftq.enqueue_ptr[FTQ_INDEX_WIDTH-1:0] + FTQ_INDEX_WIDTH'(index);
    end
    for (int unsigned index = 0; index < BLOCKS; index++) begin
      if (!ftq_bpu_ready) fail($sformatf("%s: the queue is not ready after a flush", timing.name()));
      block = '0;
      block.start_pc = window + PC_WIDTH'(index * WINDOW_BYTES);
      block.end_pc = block.start_pc + PC_WIDTH'(WINDOW_BYTES);
      block.end_kind = END_WINDOW;
      block.next_pc = block.end_pc;
      meta = '0;
      meta.btb_known = '1;
      bpu_ftq_write_valid_p3 <= 1'b1;
      bpu_ftq_block_p3 <= block;
      bpu_ftq_meta_p3 <= meta;
      @(posedge clk);
    end
    bpu_ftq_write_valid_p3 <= 1'b0;
    while (u_ftq.route_ptr != u_ftq.enqueue_ptr) @(posedge clk);

    // Commit before the redirect as the timing asks
    source_block = (timing == SOURCE_COMMITTED) ? 1 : 0;
    source_entry = entry[source_block];
    x_entry = entry[source_block+1];
    if (timing != SOURCE_ROUTED) begin
      be_ftq_commit_valid <= 1'b1;
      be_ftq_commit_index <= source_entry;
      @(posedge clk);
      be_ftq_commit_valid <= 1'b0;
    end

    // Present the decoder redirect in the cycle the train pointer reads the first entry
    source_window = window + PC_WIDTH'(source_block * WINDOW_BYTES);
    source_pc = source_window + PC_WIDTH'(WINDOW_BYTES - 4);
    target = random_window();
    expected_set = kh_ref_pkg::reference_btb_set(source_window, source_window);
    expected_way = '0;
    expected_way.valid = 1'b1;
    expected_way.offset = source_pc[WINDOW_OFFSET_WIDTH-1:1];
    expected_way.cfi = CFI_JUMP;
    expected_way.compressed = 1'b0;
    expected_way.tag = kh_ref_pkg::reference_btb_tag(source_pc);
    expected_way.target = target[1+:BTB_TARGET_WIDTH];
    deliver_ftq_redirect_valid <= 1'b1;
    deliver_ftq_redirect.ftq_index <= x_entry;
    deliver_ftq_redirect.pc <= source_pc + PC_WIDTH'(4);
    deliver_ftq_redirect.target <= target;
    deliver_ftq_redirect.retry <= 1'b0;
    deliver_ftq_redirect_source_valid <= 1'b1;
    deliver_ftq_redirect_source.ftq_index <= source_entry;
    deliver_ftq_redirect_source.pc <= source_pc;
    deliver_ftq_redirect_source.compressed <= 1'b0;
    deliver_ftq_redirect_source.cfi <= CFI_JUMP;
    seen = 1'b0;
    watching = 1'b1;
    #1;
    if (timing == SOURCE_BEING_READ && !(u_ftq.train_take && u_ftq.train_index == source_entry)) begin
      fail($sformatf("%s: training did not read the source's entry in the redirect cycle",
                     timing.name()));
    end
    @(posedge clk);
    idle_inputs();

    // Commit the source's entry, then wait for the BTB write
    be_ftq_commit_valid <= 1'b1;
    be_ftq_commit_index <= source_entry;
    @(posedge clk);
    be_ftq_commit_valid <= 1'b0;
    waited = 0;
    while (!seen && waited < WRITE_WAIT) begin
      @(posedge clk);
      waited++;
    end
    watching = 1'b0;
    checks++;
    if (!seen) begin
      fail($sformatf("%s: no BTB write of the jump at %h in set %0d within %0d cycles",
                     timing.name(), source_pc, expected_set, WRITE_WAIT));
    end
  endtask

  initial begin
    timing_e timing;
    idle_inputs();
    watching = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      timing = timing_e'(round % 3);
      run_round(timing);
      if (round % 10 == 9) $display("progress: %0d rounds, %0d failures", round + 1, failures);
    end
    $display("ftq_source_train: %0d checks, %0d failures", checks, failures);
    if (failures == 0 && checks == ROUNDS) $display("TEST PASSED");
    else begin
      $error("%0d of %0d rounds lost the decoder-found jump", failures, checks);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
