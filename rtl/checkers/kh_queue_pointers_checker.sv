// Queue pointer checker

module kh_queue_pointers_checker #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSH_COUNT_WIDTH = 1,
    parameter int unsigned POP_COUNT_WIDTH = 1,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                        flush,
    input logic                        push,
    input logic [PUSH_COUNT_WIDTH-1:0] push_count,
    input logic [ POP_COUNT_WIDTH-1:0] pop_count,
    input logic [   POINTER_WIDTH-1:0] head,
    input logic [   POINTER_WIDTH-1:0] tail,
    input logic [     COUNT_WIDTH-1:0] count
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A queue of one entry would have no pointer bits
  initial begin
    if (DEPTH < 2) $error("queue depth %0d is below 2", DEPTH);
  end

  // State and steps as plain numbers
  int unsigned head_index;
  int unsigned tail_index;
  int unsigned entries;
  int unsigned pushed;
  int unsigned popped;

  assign head_index = int'(head);
  assign tail_index = int'(tail);
  assign entries = int'(count);
  assign pushed = push ? int'(push_count) : 0;
  assign popped = int'(pop_count);

  // Empty out of reset
  a_reset_empty :
  assert property ($rose(rst_n) |-> head == '0 && tail == '0 && count == '0);

  // Count and pointers within the depth
  a_count_bound :
  assert property (entries <= DEPTH);
  a_pointer_range :
  assert property (head_index < DEPTH && tail_index < DEPTH);

  // The tail lies count entries past the head, and a full queue has them equal
  a_pointers_match_count :
  assert property ((head_index + entries) % DEPTH == tail_index);

  // No push beyond the free entries and no pop beyond the count. Entries popped in the same cycle
  // do not make room, because every writer decides its room from the count alone.
  a_no_overflow :
  assert property (entries + pushed <= DEPTH);
  a_no_underflow :
  assert property (popped <= entries);

  // Count steps by the pushes less the pops
  a_count_step :
  assert property (!flush |=> entries == $past(entries + pushed - popped));

  // A flush empties the queue
  a_flush_clears :
  assert property (flush |=> head == '0 && tail == '0 && count == '0);

endmodule
