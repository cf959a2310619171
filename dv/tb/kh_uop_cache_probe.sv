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

  // Backdoor of the arrays. The micro-op cache description does not give its backdoor map yet, so
  // every access fails the test instead of guessing instance names.
  function automatic void no_map(string what);
    fail($sformatf("micro-op cache backdoor map not available: cannot %s", what));
  endfunction

  function automatic int line_bits();
    return 1;
  endfunction

  function automatic int tag_bits();
    return 1;
  endfunction

  function automatic bit find_line(input logic [PC_WIDTH-1:0] pc, output int set, output int way);
    set = pc[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH];
    way = 0;
    no_map($sformatf("find the line of %h", pc));
    return 0;
  endfunction

  function automatic void flip_line_bit(int set, int way, int index);
    no_map($sformatf("flip line bit %0d of set %0d way %0d", index, set, way));
  endfunction

  function automatic void flip_tag_bit(int set, int way, int index);
    no_map($sformatf("flip tag bit %0d of set %0d way %0d", index, set, way));
  endfunction

  function automatic void set_valid_flop(int set, int way, int copy, bit value);
    no_map($sformatf("set valid flop %0d of set %0d way %0d", copy, set, way));
  endfunction

endmodule
