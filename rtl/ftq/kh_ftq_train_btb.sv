// BTB training of one committed block

module kh_ftq_train_btb
  import kh_pkg::*;
  import kh_bpu_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH   = 4,
    parameter int unsigned RECENT_DEPTH  = 8,
    parameter int unsigned POINTER_WIDTH = FTQ_INDEX_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    // FTQ pointers that bound the life of a recent write
    input logic [POINTER_WIDTH-1:0] ftq_train_enqueue_ptr,
    input logic [POINTER_WIDTH-1:0] ftq_train_train_ptr,

    // Committed entry in stage 2
    input logic                      train_valid,
    input logic       [PC_WIDTH-1:0] train_start_pc,
    input block_end_e                train_end_kind,
    input logic       [PC_WIDTH-1:0] train_end_pc,
    input logic                      train_cut_valid,
    input logic                      train_cut_backend,

    // Transfer that the BTB learns
    input logic                     train_event_valid,
    input logic      [PC_WIDTH-1:0] train_event_pc,
    input logic                     train_event_compressed,
    input cfi_kind_e                train_event_cfi,
    input logic                     train_event_taken,
    input logic      [PC_WIDTH-1:0] train_event_target,

    // Ways read at prediction, the sets whose rows training may merge into, and the retired ways
    // that are never allocated
    input btb_entry_t [BTB_READ_WAYS-1:0] train_btb_ways,
    input logic       [BTB_READ_SETS-1:0] train_btb_known,
    input logic       [     BTB_WAYS-1:0] train_btb_retired,

    // BTB writes
    output logic        train_btb_update_valid,
    output btb_update_t train_btb_update,
    input  logic        btb_train_update_ready
);

  localparam int unsigned BTB_WAIT_WIDTH = 5;
  localparam logic [BTB_WAIT_WIDTH-1:0] BTB_FORCE_WAIT = BTB_WAIT_WIDTH'(16);

  // A way stores the target from bit 1
  localparam int unsigned TARGET_LOW = 1;

  logic [BTB_WAY_WIDTH-1:0] btb_victim;
  logic                     btb_allocate;

  // For a non-transfer S, clear the way that ended S's block at a taken end: a 2-byte claim two
  // bytes before the end or a 4-byte claim four bytes before it, at or after S. Besides a way at S,
  // this finds a way inside a 32-bit S and a 2-byte claim at a straddling instruction after S, whose
  // dropped first half left S as the last delivered uop.
  logic [     PC_WIDTH-1:0] end_short_pc;
  logic [     PC_WIDTH-1:0] end_long_pc;
  logic                     end_short_found;
  logic                     end_long_found;
  logic                     end_applies;
  logic [     PC_WIDTH-1:0] event_pc;

  assign end_short_pc = train_end_pc - PC_WIDTH'(2);
  assign end_long_pc  = train_end_pc - PC_WIDTH'(4);

  always_comb begin
    int unsigned short_base;
    int unsigned long_base;
    short_base = (end_short_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH]) ?
        BTB_WAYS : 0;
    long_base = (end_long_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH]) ?
        BTB_WAYS : 0;
    end_short_found = 1'b0;
    end_long_found = 1'b0;
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      end_short_found |= train_btb_ways[short_base+way].valid &&
          train_btb_ways[short_base+way].compressed &&
          train_btb_ways[short_base+way].tag == btb_tag(
          end_short_pc
      ) && train_btb_ways[short_base+way].offset == end_short_pc[WINDOW_OFFSET_WIDTH-1:1];
      end_long_found |= train_btb_ways[long_base+way].valid &&
          !train_btb_ways[long_base+way].compressed &&
          train_btb_ways[long_base+way].tag == btb_tag(
          end_long_pc
      ) && train_btb_ways[long_base+way].offset == end_long_pc[WINDOW_OFFSET_WIDTH-1:1];
    end
  end

  // Test that the block end lies after S and at most two bytes past the end of S, without adders
  // on the event PC. The distance is at most six, so the PCs are split at bit 3: the upper parts
  // must be equal or one apart and the low bits give the distance. An end bound that wraps past
  // the top of the address space matches no end, as in the sum it replaces.
  localparam int unsigned END_SPLIT = 3;
  localparam int unsigned END_HIGH_WIDTH = PC_WIDTH - END_SPLIT;

  logic [END_HIGH_WIDTH-1:0] event_high;
  logic [END_HIGH_WIDTH-1:0] event_high_next;
  logic [END_HIGH_WIDTH-1:0] end_high;
  logic [     END_SPLIT-1:0] event_low;
  logic [     END_SPLIT-1:0] end_low;
  logic [     END_SPLIT-1:0] end_distance;
  logic [       END_SPLIT:0] end_reach;
  logic                      event_high_last;
  logic                      end_in_reach;

  assign event_high = train_event_pc[PC_WIDTH-1:END_SPLIT];
  assign event_low = train_event_pc[END_SPLIT-1:0];
  assign end_high = train_end_pc[PC_WIDTH-1:END_SPLIT];
  assign end_low = train_end_pc[END_SPLIT-1:0];
  assign event_high_next = event_high + 1'b1;
  assign event_high_last = &event_high;
  assign end_distance = end_low - event_low;
  assign end_reach = train_event_compressed ? (END_SPLIT + 1)'(4) : (END_SPLIT + 1)'(6);

  assign end_in_reach = (END_SPLIT + 1)'(end_distance) <= end_reach &&
      ((end_high == event_high && end_low > event_low &&
        !(event_high_last && (END_SPLIT + 1)'(event_low) + end_reach > (END_SPLIT + 1)'(7))) ||
       (end_high == event_high_next && !event_high_last && end_low < event_low));

  assign end_applies = train_event_cfi == CFI_NONE && !(train_cut_valid && train_cut_backend) &&
      train_end_kind == END_TAKEN && end_in_reach;

  // Take the claim only at or after S. Under end_applies the distance is end_distance, and an end
  // below the claim size wraps the claim PC to the top, which is at or after S.
  always_comb begin
    event_pc = train_event_pc;
    if (end_applies && end_short_found &&
        (end_distance >= END_SPLIT'(2) || train_end_pc[PC_WIDTH-1:1] == '0)) begin
      event_pc = end_short_pc;
    end else if (end_applies && end_long_found &&
                 (end_distance >= END_SPLIT'(4) || train_end_pc[PC_WIDTH-1:2] == '0)) begin
      event_pc = end_long_pc;
    end
  end

  // Look up the sets of both windows in the BTB queue. The keys come from the registered start
  // PC, so the search runs beside the end search. Each window's set is formed here once, and the
  // look-up, the follow compare and the written set all use it, so they always name one set.
  localparam int unsigned WINDOWS = 2;

  typedef struct packed {
    logic [BTB_SET_WIDTH-1:0]  set;
    btb_entry_t [BTB_WAYS-1:0] ways;
  } btb_row_write_t;

  logic           [     PC_WIDTH-1:0]                    window_end;
  logic           [      WINDOWS-1:0][BTB_SET_WIDTH-1:0] window_set;
  logic           [      WINDOWS-1:0]                    btb_lookup_hit;
  btb_row_write_t [      WINDOWS-1:0]                    btb_lookup_data;
  logic                                                  btb_push_valid;
  logic                                                  btb_push_dropped;
  btb_row_write_t                                        btb_push_data;
  logic           [      WINDOWS-1:0]                    window_follow;
  logic                                                  btb_write;
  btb_row_write_t                                        btb_update;
  logic           [POINTER_WIDTH-1:0]                    btb_lookup_ptr_q;

  assign window_end = {
    train_start_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };
  // Set A carries the block's start half, and set B is the next window's first-half set
  assign window_set[0] = btb_set(train_start_pc, train_start_pc);
  assign window_set[1] = btb_set(train_start_pc, window_end);

  // Give the BTB queue the pointer of the entry in stage 2, whose rows it looks up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_lookup_ptr_q <= '0;
    end else begin
      btb_lookup_ptr_q <= ftq_train_train_ptr;
    end
  end

  // Form the row of each window: the youngest queued or recent copy of its set, or the row read at
  // prediction. A window has no row when its set was neither read nor offline at prediction and
  // no copy is found.
  logic                                   event_window;
  btb_entry_t [WINDOWS-1:0][BTB_WAYS-1:0] window_row;
  logic       [WINDOWS-1:0]               window_known;

  assign event_window = event_pc[WINDOW_OFFSET_WIDTH] ^ train_start_pc[WINDOW_OFFSET_WIDTH];

  always_comb begin
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        window_row[window][way] = btb_lookup_hit[window] ? btb_lookup_data[window].ways[way] :
            train_btb_ways[window*BTB_WAYS+way];
      end
      window_known[window] = btb_lookup_hit[window] || train_btb_known[window];
    end
  end

  // Register the BTB event and the rows of both windows. The end search and the tag match do not
  // fit in one cycle together, so the BTB row is formed one cycle after the other rows. The window
  // that the end search picks selects its row only in stage 3, so the end search drives one flop
  // rather than the select of a whole row.
  logic                                                 btb_valid_q;
  logic       [        PC_WIDTH-1:0]                    btb_event_pc_q;
  logic                                                 btb_event_compressed_q;
  cfi_kind_e                                            btb_event_cfi_q;
  logic                                                 btb_event_taken_q;
  logic       [BTB_TARGET_WIDTH-1:0]                    btb_event_target_q;
  logic                                                 btb_window_q;
  logic       [         WINDOWS-1:0][BTB_SET_WIDTH-1:0] btb_window_set_q;
  btb_entry_t [         WINDOWS-1:0][     BTB_WAYS-1:0] btb_rows_q;
  logic       [         WINDOWS-1:0]                    btb_known_q;
  logic       [         WINDOWS-1:0]                    btb_follow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_valid_q <= 1'b0;
    end else begin
      btb_valid_q <= train_valid && train_event_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (train_valid && train_event_valid) begin
      btb_event_pc_q         <= event_pc;
      btb_event_compressed_q <= train_event_compressed;
      btb_event_cfi_q        <= train_event_cfi;
      btb_event_taken_q      <= train_event_taken;
      btb_event_target_q     <= train_event_target[TARGET_LOW+:BTB_TARGET_WIDTH];
      btb_window_q           <= event_window;
      btb_window_set_q       <= window_set;
      btb_rows_q             <= window_row;
      btb_known_q            <= window_known;
      btb_follow_q           <= window_follow;
    end
  end

  // Train on the write of the entry ahead when it writes the same set. That write is formed in
  // the cycle of the lookup, so stage 3 takes it from the queue's register.
  btb_entry_t [BTB_WAYS-1:0] btb_row;
  logic                      btb_follow;
  btb_entry_t [BTB_WAYS-1:0] btb_base;
  logic                      btb_base_known;

  always_comb begin
    for (int unsigned window = 0; window < WINDOWS; window++) begin
      window_follow[window] = window_set[window] == btb_update.set;
    end
  end

  assign btb_row    = btb_window_q ? btb_rows_q[1] : btb_rows_q[0];
  assign btb_follow = btb_window_q ? btb_follow_q[1] : btb_follow_q[0];
  assign btb_base   = btb_follow && btb_push_valid ? btb_push_data.ways : btb_row;
  // A write carries the whole row, so a set without a known row is not written, which keeps its
  // own ways
  assign btb_base_known = (btb_follow && btb_push_valid) ||
      (btb_window_q ? btb_known_q[1] : btb_known_q[0]);

  // Find the event's way in the row trained on
  logic       [     BTB_WAYS-1:0] event_match;
  logic       [     BTB_WAYS-1:0] event_free;
  logic       [     BTB_WAYS-1:0] event_changes;
  logic                           found_changes;
  logic                           event_found;
  logic       [BTB_WAY_WIDTH-1:0] event_way;
  logic       [BTB_WAY_WIDTH-1:0] free_way;
  logic                           free_found;
  btb_entry_t                     event_entry;

  // A retired way keeps its contents but is masked from lookup, so a transfer found only there is
  // allocated again in an active way
  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      event_match[way] = btb_base[way].valid && !train_btb_retired[way] &&
          btb_base[way].tag == btb_tag(btb_event_pc_q) &&
          btb_base[way].offset == btb_event_pc_q[WINDOW_OFFSET_WIDTH-1:1];
      event_free[way] = !btb_base[way].valid && !train_btb_retired[way];
      event_changes[way] = btb_base[way].cfi != btb_event_cfi_q ||
          btb_base[way].compressed != btb_event_compressed_q ||
          (btb_event_taken_q &&
           btb_base[way].target != btb_event_target_q);
    end

    event_found   = 1'b0;
    event_way     = '0;
    found_changes = 1'b0;
    free_found    = 1'b0;
    free_way      = '0;
    for (int unsigned way = BTB_WAYS; way > 0; way--) begin
      if (event_match[way-1]) begin
        event_found   = 1'b1;
        event_way     = BTB_WAY_WIDTH'(way - 1);
        found_changes = event_changes[way-1];
      end
      if (event_free[way-1]) begin
        free_found = 1'b1;
        free_way   = BTB_WAY_WIDTH'(way - 1);
      end
    end
  end

  // Allocate only while some way is active. With every way retired the victim falls back to a
  // retired way, so the transfer is dropped and the row is not written for it.
  logic btb_way_active;
  logic btb_event_allocates;

  assign btb_way_active = !(&train_btb_retired);
  assign btb_event_allocates = btb_event_taken_q && btb_event_cfi_q != CFI_NONE && btb_way_active;

  // Correct a found way, clear it for a non-transfer, or allocate a taken transfer
  always_comb begin
    event_entry            = '0;
    event_entry.valid      = 1'b1;
    event_entry.offset     = btb_event_pc_q[WINDOW_OFFSET_WIDTH-1:1];
    event_entry.cfi        = btb_event_cfi_q;
    event_entry.compressed = btb_event_compressed_q;
    event_entry.tag        = btb_tag(btb_event_pc_q);
    event_entry.target     = btb_event_target_q;

    btb_update.set         = btb_window_q ? btb_window_set_q[1] : btb_window_set_q[0];
    btb_update.ways        = btb_base;
    btb_allocate           = 1'b0;

    if (event_found) begin
      if (btb_event_cfi_q == CFI_NONE) begin
        btb_update.ways[event_way] = '0;
      end else begin
        btb_update.ways[event_way].cfi = btb_event_cfi_q;
        btb_update.ways[event_way].compressed = btb_event_compressed_q;
        if (btb_event_taken_q) begin
          btb_update.ways[event_way].target = event_entry.target;
        end
      end
    end else if (btb_event_allocates) begin
      btb_update.ways[free_found?free_way : btb_victim] = event_entry;
      btb_allocate = !free_found;
    end

    // Write only a changed row. Clearing a found way and allocating always change it, because a
    // found way is valid and an equal victim would have been found, so only a corrected way is
    // compared, field by field beside the tag match rather than over the whole row. A row formed
    // on the write ahead is written even unchanged when its queue dropped that write, because no
    // copy of it is left.
    btb_write = btb_valid_q && btb_base_known &&
        ((event_found ? (btb_event_cfi_q == CFI_NONE || found_changes) :
                        btb_event_allocates) ||
         (btb_follow && btb_push_valid && btb_push_dropped));
    if (!btb_valid_q || !btb_base_known) btb_allocate = 1'b0;
  end

  // Queue the BTB writes, merged and forwarded by set like the other rows
  btb_row_write_t btb_queue_head;

  kh_ftq_queue #(
      .WIDTH        ($bits(btb_row_write_t)),
      .DEPTH        (QUEUE_DEPTH),
      .MERGE        (1'b1),
      .KEY_WIDTH    (BTB_SET_WIDTH),
      .LOOKUPS      (WINDOWS),
      .RECENT_DEPTH (RECENT_DEPTH),
      .POINTER_WIDTH(POINTER_WIDTH)
  ) u_btb_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .train_queue_lookup_key  (window_set),
      .queue_train_lookup_hit  (btb_lookup_hit),
      .queue_train_lookup_data (btb_lookup_data),
      .train_queue_stage_valid (btb_valid_q),
      .train_queue_push_valid  (btb_write),
      .train_queue_push_data   (btb_update),
      .queue_train_push_valid  (btb_push_valid),
      .queue_train_push_dropped(btb_push_dropped),
      .queue_train_push_data   (btb_push_data),
      .ftq_queue_enqueue_ptr   (ftq_train_enqueue_ptr),
      .ftq_queue_train_ptr     (btb_lookup_ptr_q),
      .queue_array_valid       (train_btb_update_valid),
      .queue_array_data        (btb_queue_head),
      .array_queue_ready       (btb_train_update_ready)
  );

  // Replace ways round robin when the set is full, stepping over retired ways
  logic [BTB_WAY_WIDTH-1:0] btb_round_robin;

  always_comb begin
    btb_victim = btb_round_robin;
    for (int unsigned step = BTB_WAYS; step > 0; step--) begin
      logic [BTB_WAY_WIDTH-1:0] way;
      way = btb_round_robin + BTB_WAY_WIDTH'(step - 1);
      if (!train_btb_retired[way]) btb_victim = way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_round_robin <= '0;
    end else if (btb_allocate) begin
      btb_round_robin <= btb_victim + 1'b1;
    end
  end

  // Force the head onto the port after 16 cycles of waiting
  logic [    BTB_WAIT_WIDTH-1:0] btb_wait_count;

  // Forced writes, read by the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERF_COUNTER_WIDTH-1:0] btb_force_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btb_wait_count  <= '0;
      btb_force_count <= '0;
    end else begin
      if (!train_btb_update_valid || btb_train_update_ready) begin
        btb_wait_count <= '0;
      end else if (btb_wait_count != BTB_FORCE_WAIT) begin
        btb_wait_count <= btb_wait_count + 1'b1;
      end
      if (train_btb_update.force_write && btb_train_update_ready) begin
        btb_force_count <= btb_force_count + 1'b1;
      end
    end
  end

  always_comb begin
    train_btb_update.force_write = train_btb_update_valid && btb_wait_count == BTB_FORCE_WAIT;
    train_btb_update.set         = btb_queue_head.set;
    train_btb_update.ways        = btb_queue_head.ways;
  end

  // The queue returns whole writes, whose sets are already known here, and a way stores only
  // part of the target
  logic unused_bits;

  assign unused_bits = ^{btb_lookup_data[0].set, btb_lookup_data[1].set, btb_push_data.set,
                         train_event_target[PC_WIDTH-1:TARGET_LOW+BTB_TARGET_WIDTH],
                         train_event_target[TARGET_LOW-1:0]};

endmodule
