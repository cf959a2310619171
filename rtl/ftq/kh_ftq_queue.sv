// Training write queue

module kh_ftq_queue
  import kh_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,

    // Write from the training stage. The stage valid is an early superset of the push valid, and
    // the data is defined whenever it is high.
    input logic             train_queue_stage_valid,
    input logic             train_queue_push_valid,
    input logic [WIDTH-1:0] train_queue_push_data,

    // Head towards the array
    output logic             queue_array_valid,
    output logic [WIDTH-1:0] queue_array_data,
    input  logic             array_queue_ready,

    // Writes dropped on a full queue
    output logic [PERF_COUNTER_WIDTH-1:0] queue_drop_count
);

  logic                   stage_valid_q;
  logic                   push_valid_q;
  logic [      WIDTH-1:0] push_data_q;
  logic [COUNT_WIDTH-1:0] occupied_count;
  logic [      WIDTH-1:0] slot_data      [DEPTH];

  logic [      WIDTH-1:0] slot_above     [DEPTH];

  logic                   full;
  logic                   push;
  logic                   pop;
  logic                   drop;

  // Slot 0 is the head, so the array reads a flop and no index select
  assign full = occupied_count == COUNT_WIDTH'(DEPTH);
  assign queue_array_valid = occupied_count != '0;
  assign queue_array_data = slot_data[0];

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

  // Take a write only with room, since the rows are hints
  assign pop  = queue_array_valid && array_queue_ready;
  assign push = push_valid_q && !full;
  assign drop = push_valid_q && full;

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

  // Shift toward the head on a pop and store the row behind the occupied slots. The row is
  // written on the stage valid whether or not it is pushed, because the slot behind the occupied
  // ones is free either way. The slots are reset because the
  // arrays pick their bank from the head row even while the queue is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) slot_data[slot] <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        logic write_slot;
        write_slot = stage_valid_q &&
            (pop ? occupied_count == COUNT_WIDTH'(slot + 1) : occupied_count == COUNT_WIDTH'(slot));
        if (write_slot) begin
          slot_data[slot] <= push_data_q;
        end else if (pop) begin
          slot_data[slot] <= slot_above[slot];
        end
      end
    end
  end

endmodule
