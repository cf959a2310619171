// Training write queue

module kh_ftq_queue
  import kh_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit MERGE = 1'b0,
    parameter int unsigned KEY_WIDTH = 8,
    parameter int unsigned LOOKUPS = 1,
    parameter int unsigned RECENT_DEPTH = 8,
    parameter int unsigned POINTER_WIDTH = 5,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1,
    localparam int unsigned RECENT_INDEX_WIDTH = $clog2(RECENT_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Write from the training stage. The row index is the top KEY_WIDTH bits of the data. The
    // stage valid is an early superset of the push valid, and the data is defined whenever it is
    // high.
    input logic             train_queue_stage_valid,
    input logic             train_queue_push_valid,
    input logic [WIDTH-1:0] train_queue_push_data,

    // Head towards the array
    output logic             queue_array_valid,
    output logic [WIDTH-1:0] queue_array_data,
    input  logic             array_queue_ready,

    // Merge port, tied off without MERGE: rows looked up by training and the youngest copy of
    // each held here, and the registered write for the entry one stage behind
    input  logic [LOOKUPS-1:0][KEY_WIDTH-1:0] train_queue_lookup_key,
    output logic [LOOKUPS-1:0]                queue_train_lookup_hit,
    output logic [LOOKUPS-1:0][    WIDTH-1:0] queue_train_lookup_data,
    output logic                              queue_train_push_valid,
    output logic [  WIDTH-1:0]                queue_train_push_data,
    output logic                              queue_train_push_dropped,

    // FTQ pointers that bound the life of a recent write: the enqueue pointer, and the pointer
    // of the entry that looks its rows up
    input logic [POINTER_WIDTH-1:0] ftq_queue_enqueue_ptr,
    input logic [POINTER_WIDTH-1:0] ftq_queue_train_ptr
);

  logic                   stage_valid_q;
  logic                   push_valid_q;
  logic [      WIDTH-1:0] push_data_q;
  logic [COUNT_WIDTH-1:0] occupied_count;
  logic [      WIDTH-1:0] slot_data      [DEPTH];
  logic [      WIDTH-1:0] slot_above     [DEPTH];
  logic [  KEY_WIDTH-1:0] push_key;

  logic                   full;
  logic                   push;
  logic                   pop;
  logic                   drop;
  logic                   merge;
  logic [      DEPTH-1:0] merge_slot;

  // Slot 0 is the head, so the array reads a flop and no index select
  assign full              = occupied_count == COUNT_WIDTH'(DEPTH);
  assign queue_array_valid = occupied_count != '0;
  assign queue_array_data  = slot_data[0];
  assign pop               = queue_array_valid && array_queue_ready;
  assign push_key          = push_data_q[WIDTH-1-:KEY_WIDTH];

  // Register the write, because the training stage decides the push late in its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      push_valid_q  <= 1'b0;
    end else begin
      stage_valid_q <= train_queue_stage_valid;
      push_valid_q  <= train_queue_push_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (train_queue_stage_valid) push_data_q <= train_queue_push_data;
  end

  // Merge into a waiting slot of the same row. The head is left alone: the array may take it in
  // this cycle, and a waiting head must stay unchanged until it is taken.
  always_comb begin
    for (int unsigned slot = 0; slot < DEPTH; slot++) begin
      merge_slot[slot] = MERGE && slot != 0 && COUNT_WIDTH'(slot) < occupied_count &&
          slot_data[slot][WIDTH-1-:KEY_WIDTH] == push_key;
    end
  end

  // Take a write only with room or a row to merge into, since the rows are hints
  assign merge = push_valid_q && |merge_slot;
  assign push  = push_valid_q && !merge && !full;
  assign drop  = push_valid_q && !merge && full;

  // Writes dropped on a full queue, and recent writes evicted while still needed, read by the
  // testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PERF_COUNTER_WIDTH-1:0] queue_drop_count;
  logic [PERF_COUNTER_WIDTH-1:0] queue_evict_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_count   <= '0;
      queue_drop_count <= '0;
    end else begin
      if (push != pop) begin
        occupied_count <= push ? occupied_count + 1'b1 : occupied_count - 1'b1;
      end
      if (drop) queue_drop_count <= queue_drop_count + 1'b1;
    end
  end

  // Pick the row each slot takes on a pop; the last slot keeps its own
  always_comb begin
    for (int unsigned slot = 0; slot + 1 < DEPTH; slot++) slot_above[slot] = slot_data[slot+1];
    slot_above[DEPTH-1] = slot_data[DEPTH-1];
  end

  // Shift toward the head on a pop, store a merge in place, and store a new row behind the
  // occupied slots. The row is written behind them on the stage valid whether or not it is
  // pushed, because that slot is free either way. The slots are reset because the arrays pick
  // their bank from the head row even while the queue is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) slot_data[slot] <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        logic write_behind;
        logic write_merge;
        write_behind = stage_valid_q && !merge &&
            (pop ? occupied_count == COUNT_WIDTH'(slot + 1) : occupied_count == COUNT_WIDTH'(slot));
        write_merge = push_valid_q &&
            (pop ? slot + 1 < DEPTH && merge_slot[(slot+1)%DEPTH] : merge_slot[slot]);
        if (write_behind || write_merge) begin
          slot_data[slot] <= push_data_q;
        end else if (pop) begin
          slot_data[slot] <= slot_above[slot];
        end
      end
    end
  end

  if (MERGE) begin : g_merge
    // An entry of pointer enqueue + 3 or later reads its row after a write in this cycle, because
    // at most three blocks (P1 to P3) have read their rows and not yet been written into the FTQ.
    localparam logic [POINTER_WIDTH-1:0] READ_LAG = POINTER_WIDTH'(3);

    logic [      RECENT_DEPTH-1:0] recent_live;
    logic [         KEY_WIDTH-1:0] recent_key    [RECENT_DEPTH];
    logic [             WIDTH-1:0] recent_data   [RECENT_DEPTH];
    logic [     POINTER_WIDTH-1:0] recent_until  [RECENT_DEPTH];
    logic [RECENT_INDEX_WIDTH-1:0] recent_victim;

    assign queue_train_push_valid   = push_valid_q;
    assign queue_train_push_data    = push_data_q;
    assign queue_train_push_dropped = drop;

    // Register the row that the array takes and file it in the next cycle. The array's ready comes
    // late through the lookup's bank use, so it drives one flop here instead of the file's write
    // enables, and the look-up searches the register meanwhile.
    logic                     popped_valid_q;
    logic [        WIDTH-1:0] popped_data_q;
    logic [POINTER_WIDTH-1:0] popped_until_q;
    logic [    KEY_WIDTH-1:0] popped_key;
    logic                     popped_live;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        popped_valid_q <= 1'b0;
      end else begin
        popped_valid_q <= pop;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_array_valid) begin
        popped_data_q  <= queue_array_data;
        popped_until_q <= ftq_queue_enqueue_ptr + READ_LAG;
      end
    end

    assign popped_key  = popped_data_q[WIDTH-1-:KEY_WIDTH];
    assign popped_live = popped_valid_q && popped_until_q != ftq_queue_train_ptr;

    // Keep each row written to the array until every entry that may have read the row before
    // the write has been trained. A new write of a kept row replaces it in place.
    logic [      RECENT_DEPTH-1:0] recent_same;
    logic [      RECENT_DEPTH-1:0] recent_expire;
    logic                          recent_found;
    logic                          free_found;
    logic [RECENT_INDEX_WIDTH-1:0] recent_place;
    logic [RECENT_INDEX_WIDTH-1:0] free_place;
    logic                          evict;

    always_comb begin
      recent_found = 1'b0;
      recent_place = '0;
      free_found   = 1'b0;
      free_place   = '0;
      for (int unsigned entry = 0; entry < RECENT_DEPTH; entry++) begin
        recent_expire[entry] = recent_until[entry] == ftq_queue_train_ptr;
        recent_same[entry] = recent_live[entry] && !recent_expire[entry] &&
            recent_key[entry] == popped_key;
      end
      for (int unsigned entry = RECENT_DEPTH; entry > 0; entry--) begin
        if (recent_same[entry-1]) begin
          recent_found = 1'b1;
          recent_place = RECENT_INDEX_WIDTH'(entry - 1);
        end
        if (!recent_live[entry-1] || recent_expire[entry-1]) begin
          free_found = 1'b1;
          free_place = RECENT_INDEX_WIDTH'(entry - 1);
        end
      end
    end

    assign evict = popped_live && !recent_found && !free_found;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recent_live       <= '0;
        recent_victim     <= '0;
        queue_evict_count <= '0;
      end else begin
        recent_live <= recent_live & ~recent_expire;
        if (popped_live) begin
          recent_live[recent_found?recent_place : free_found?free_place : recent_victim] <= 1'b1;
        end
        if (evict) begin
          recent_victim     <= recent_victim + 1'b1;
          queue_evict_count <= queue_evict_count + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (popped_live) begin
        logic [RECENT_INDEX_WIDTH-1:0] place;
        place = recent_found ? recent_place : free_found ? free_place : recent_victim;
        recent_key[place]   <= popped_key;
        recent_data[place]  <= popped_data_q;
        recent_until[place] <= popped_until_q;
      end
    end

    // Forward the youngest copy: the registered write unless it is dropped, then the slots from the
    // tail, then the row the array took last, then the recent writes, of which at most one holds
    // the row
    always_comb begin
      for (int unsigned port = 0; port < LOOKUPS; port++) begin
        queue_train_lookup_hit[port]  = 1'b0;
        queue_train_lookup_data[port] = '0;
        for (int unsigned entry = 0; entry < RECENT_DEPTH; entry++) begin
          if (recent_live[entry] && !recent_expire[entry] &&
              recent_key[entry] == train_queue_lookup_key[port]) begin
            queue_train_lookup_hit[port]  = 1'b1;
            queue_train_lookup_data[port] = recent_data[entry];
          end
        end
        if (popped_live && popped_key == train_queue_lookup_key[port]) begin
          queue_train_lookup_hit[port]  = 1'b1;
          queue_train_lookup_data[port] = popped_data_q;
        end
        for (int unsigned slot = 0; slot < DEPTH; slot++) begin
          if (COUNT_WIDTH'(slot) < occupied_count &&
              slot_data[slot][WIDTH-1-:KEY_WIDTH] == train_queue_lookup_key[port]) begin
            queue_train_lookup_hit[port]  = 1'b1;
            queue_train_lookup_data[port] = slot_data[slot];
          end
        end
        if (push_valid_q && !drop && push_key == train_queue_lookup_key[port]) begin
          queue_train_lookup_hit[port]  = 1'b1;
          queue_train_lookup_data[port] = push_data_q;
        end
      end
    end
  end else begin : g_plain
    assign queue_train_lookup_hit   = '0;
    assign queue_train_lookup_data  = '0;
    assign queue_train_push_valid   = 1'b0;
    assign queue_train_push_data    = '0;
    assign queue_train_push_dropped = 1'b0;
    assign queue_evict_count        = '0;

    // The merge port has no use without merging
    logic unused_merge_port;

    assign unused_merge_port = ^{train_queue_lookup_key, ftq_queue_enqueue_ptr, ftq_queue_train_ptr};
  end

endmodule
