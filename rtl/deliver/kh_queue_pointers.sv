// Khulna-IFU queue pointers

module kh_queue_pointers
  import kh_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSH_COUNT_WIDTH = 1,
    parameter int unsigned POP_COUNT_WIDTH = 1,
    localparam int unsigned POINTER_WIDTH = $clog2(DEPTH),
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic flush,
    input logic push,
    input logic [PUSH_COUNT_WIDTH-1:0] push_count,
    input logic [POP_COUNT_WIDTH-1:0] pop_count,

    output logic [POINTER_WIDTH-1:0] head,
    output logic [POINTER_WIDTH-1:0] tail,
    output logic [  COUNT_WIDTH-1:0] count
);

  // Step a pointer, the depth need not be a power of two
  function automatic logic [POINTER_WIDTH-1:0] pointer_add(input logic [POINTER_WIDTH-1:0] pointer,
                                                           input int unsigned step);
    return POINTER_WIDTH'(ring_add(int'(pointer), step, DEPTH));
  endfunction

  logic [POINTER_WIDTH-1:0] head_q;
  logic [POINTER_WIDTH-1:0] tail_q;
  logic [  COUNT_WIDTH-1:0] count_q;

  // Pop at the head, push at the tail
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else if (flush) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q <= pointer_add(head_q, int'(pop_count));
      if (push) begin
        tail_q <= pointer_add(tail_q, int'(push_count));
      end
      count_q <= count_q + (push ? COUNT_WIDTH'(push_count) : '0) - COUNT_WIDTH'(pop_count);
    end
  end

  assign head  = head_q;
  assign tail  = tail_q;
  assign count = count_q;

endmodule
