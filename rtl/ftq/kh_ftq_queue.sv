// Training write queue

module kh_ftq_queue
  import kh_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned INDEX_WIDTH = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Write from the training stage
    input logic             train_queue_push_valid,
    input logic [WIDTH-1:0] train_queue_push_data,

    // Head towards the array
    output logic             queue_array_valid,
    output logic [WIDTH-1:0] queue_array_data,
    input  logic             array_queue_ready,

    // Writes dropped on a full queue
    output logic [PERF_COUNTER_WIDTH-1:0] queue_drop_count
);

  logic [INDEX_WIDTH-1:0] head_index;
  logic [INDEX_WIDTH-1:0] tail_index;
  logic [  INDEX_WIDTH:0] occupied_count;
  logic [      WIDTH-1:0] slot_data      [DEPTH];

  logic                   full;
  logic                   push;
  logic                   pop;
  logic                   drop;

  assign full = occupied_count == (INDEX_WIDTH + 1)'(DEPTH);
  assign queue_array_valid = occupied_count != '0;
  assign queue_array_data = slot_data[head_index];

  // Take a write only with room, since the rows are hints
  assign pop = queue_array_valid && array_queue_ready;
  assign push = train_queue_push_valid && !full;
  assign drop = train_queue_push_valid && full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_index       <= '0;
      tail_index       <= '0;
      occupied_count   <= '0;
      queue_drop_count <= '0;
    end else begin
      if (pop) head_index <= head_index + 1'b1;
      if (push) tail_index <= tail_index + 1'b1;
      if (push != pop) begin
        occupied_count <= push ? occupied_count + 1'b1 : occupied_count - 1'b1;
      end
      if (drop) queue_drop_count <= queue_drop_count + 1'b1;
    end
  end

  // Store the row. The slots are reset because the arrays pick their bank from the head row even
  // while the queue is empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) slot_data[slot] <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (push && tail_index == INDEX_WIDTH'(slot)) slot_data[slot] <= train_queue_push_data;
      end
    end
  end

endmodule
