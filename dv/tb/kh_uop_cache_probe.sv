// Micro-op cache counters and backdoor

module kh_uop_cache_probe
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  // Counters the specification names
  logic [PERF_COUNTER_WIDTH-1:0] decode_count;
  logic [PERF_COUNTER_WIDTH-1:0] cache_count;
  logic [PERF_COUNTER_WIDTH-1:0] detected_errors;

  assign decode_count = PERF_COUNTER_WIDTH'(tb.dut.deliver_regs_decode_count);
  assign cache_count = PERF_COUNTER_WIDTH'(tb.dut.deliver_regs_cache_count);
  assign detected_errors = PERF_COUNTER_WIDTH'(tb.dut.u_uop_cache.detected_error_count);

  // Backdoor map of the micro-op cache description
  localparam int unsigned TAG_BITS = 83;
  localparam int unsigned LINE_BITS = 736;
  localparam int unsigned LINES = UOP_CACHE_SETS * UOP_CACHE_WAYS;

  function automatic int line_bits();
    /*verilator no_inline_task*/
    return LINE_BITS;
  endfunction

  function automatic int tag_bits();
    /*verilator no_inline_task*/
    return TAG_BITS;
  endfunction

  // Tag entry of a set and way; the tag RAMs are generate instances, so each is named
  function automatic logic [TAG_BITS-1:0] peek_tag(int set, int way);
    /*verilator no_inline_task*/
    int unsigned row;
    row = set / 2;
    case ((set % 2) * UOP_CACHE_WAYS + way)
       0: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[0].u_tag_ram.peek(row);
       1: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[1].u_tag_ram.peek(row);
       2: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[2].u_tag_ram.peek(row);
       3: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[3].u_tag_ram.peek(row);
       4: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[4].u_tag_ram.peek(row);
       5: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[5].u_tag_ram.peek(row);
       6: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[6].u_tag_ram.peek(row);
       7: return tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[7].u_tag_ram.peek(row);
       8: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[0].u_tag_ram.peek(row);
       9: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[1].u_tag_ram.peek(row);
      10: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[2].u_tag_ram.peek(row);
      11: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[3].u_tag_ram.peek(row);
      12: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[4].u_tag_ram.peek(row);
      13: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[5].u_tag_ram.peek(row);
      14: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[6].u_tag_ram.peek(row);
      15: return tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[7].u_tag_ram.peek(row);
      default: return '0;
    endcase
  endfunction

  function automatic void flip_tag_bit(int set, int way, int index);
    /*verilator no_inline_task*/
    int unsigned row;
    row = set / 2;
    case ((set % 2) * UOP_CACHE_WAYS + way)
       0: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[0].u_tag_ram.flip_bit(row, index);
       1: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[1].u_tag_ram.flip_bit(row, index);
       2: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[2].u_tag_ram.flip_bit(row, index);
       3: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[3].u_tag_ram.flip_bit(row, index);
       4: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[4].u_tag_ram.flip_bit(row, index);
       5: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[5].u_tag_ram.flip_bit(row, index);
       6: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[6].u_tag_ram.flip_bit(row, index);
       7: tb.dut.u_uop_cache.g_tag_bank[0].g_tag_way[7].u_tag_ram.flip_bit(row, index);
       8: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[0].u_tag_ram.flip_bit(row, index);
       9: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[1].u_tag_ram.flip_bit(row, index);
      10: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[2].u_tag_ram.flip_bit(row, index);
      11: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[3].u_tag_ram.flip_bit(row, index);
      12: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[4].u_tag_ram.flip_bit(row, index);
      13: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[5].u_tag_ram.flip_bit(row, index);
      14: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[6].u_tag_ram.flip_bit(row, index);
      15: tb.dut.u_uop_cache.g_tag_bank[1].g_tag_way[7].u_tag_ram.flip_bit(row, index);
      default: fail($sformatf("no tag RAM for set %0d way %0d", set, way));
    endcase
  endfunction

  function automatic void flip_data_bit(int bank, int row, int index);
    /*verilator no_inline_task*/
    if (bank == 0) tb.dut.u_uop_cache.g_data_bank[0].u_data_ram.flip_bit(row, index);
    else tb.dut.u_uop_cache.g_data_bank[1].u_data_ram.flip_bit(row, index);
  endfunction

  function automatic void flip_line_bit(int set, int way, int index);
    /*verilator no_inline_task*/
    flip_data_bit(way % 2, 4 * set + way / 2, index);
  endfunction

  function automatic bit valid_flop(int set, int way, int copy);
    /*verilator no_inline_task*/
    logic [LINES-1:0] flops;
    flops = copy == 0 ? tb.dut.u_uop_cache.line_valid_a_q : tb.dut.u_uop_cache.line_valid_b_q;
    return flops[UOP_CACHE_WAYS*set+way];
  endfunction

  // Set one valid flop by depositing its whole vector
  function automatic void set_valid_flop(int set, int way, int copy, bit value);
    logic [LINES-1:0] flops;
    if (copy == 0) begin
      flops = tb.dut.u_uop_cache.line_valid_a_q;
      flops[UOP_CACHE_WAYS*set+way] = value;
`ifdef VERILATOR
      tb.dut.u_uop_cache.line_valid_a_q = flops;
`else
      $deposit(tb.dut.u_uop_cache.line_valid_a_q, flops);
`endif
    end else begin
      flops = tb.dut.u_uop_cache.line_valid_b_q;
      flops[UOP_CACHE_WAYS*set+way] = value;
`ifdef VERILATOR
      tb.dut.u_uop_cache.line_valid_b_q = flops;
`else
      $deposit(tb.dut.u_uop_cache.line_valid_b_q, flops);
`endif
    end
  endfunction

  // Way of the valid line whose entry PC is pc
  function automatic bit find_line(input logic [PC_WIDTH-1:0] pc, output int set, output int way);
    /*verilator no_inline_task*/
    set = pc[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH];
    for (way = 0; way < UOP_CACHE_WAYS; way++) begin
      logic [TAG_BITS-1:0] tag;
      if (!valid_flop(set, way, 0) || !valid_flop(set, way, 1)) continue;
      tag = peek_tag(set, way);
      if (tag[3:0] == pc[4:1] && tag[33:4] == pc[PC_WIDTH-1:10]) return 1;
    end
    way = 0;
    return 0;
  endfunction

  // Way of the valid line that a lookup reads after a straddling line of the given window: such a
  // line ends at halfword 17, and its continuation enters the next window at its second halfword
  function automatic bit find_continuation(input logic [PC_WIDTH-1:0] window, output int set, output int way);
    /*verilator no_inline_task*/
    int straddle_set;
    straddle_set = window[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH];
    for (int candidate = 0; candidate < UOP_CACHE_WAYS; candidate++) begin
      logic [TAG_BITS-1:0] tag;
      if (!valid_flop(straddle_set, candidate, 0) || !valid_flop(straddle_set, candidate, 1)) continue;
      tag = peek_tag(straddle_set, candidate);
      if (tag[33:4] == window[PC_WIDTH-1:10] && tag[38:34] == 5'd17 && tag[42])
        return find_line(window + 2 ** WINDOW_OFFSET_WIDTH + 2, set, way);
    end
    set = 0;
    way = 0;
    return 0;
  endfunction

endmodule
