// Micro-op cache

module kh_uop_cache
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance, tags first
    input  array_maint_t  [UOP_CACHE_ARRAYS-1:0] safety_ucache_maint,
    output array_report_t [UOP_CACHE_ARRAYS-1:0] ucache_safety_report,

    // Squash, flush and enable
    input squash_t ftq_squash,
    input logic    be_ucache_flush_valid,
    input logic    regs_ucache_enable,

    // Router
    input  logic              fetch_ucache_lookup_valid,
    input  uop_cache_lookup_t fetch_ucache_lookup,
    output logic              ucache_fetch_lookup_ready,
    output logic              ucache_fetch_result_valid,
    output uop_cache_result_t ucache_fetch_result,
    input  logic              fetch_ucache_result_ready,
    input  logic              fetch_ucache_result_accept,

    // Delivery
    output logic        [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    output decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    input  logic                                   deliver_ucache_ready,

    // Fill from the decode path
    input logic        [DECODE_WIDTH-1:0] decode_ucache_fill_valid,
    input decode_uop_t [DECODE_WIDTH-1:0] decode_ucache_fill_uop,

    // L1I eviction notices
    input  logic                l1i_ucache_evict_valid,
    output logic                ucache_l1i_evict_ready,
    input  logic [PA_WIDTH-1:0] l1i_ucache_evict_paddr
);

  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned SETS = UOP_CACHE_SETS;
  localparam int unsigned SET_WIDTH = UOP_CACHE_SET_WIDTH;
  localparam int unsigned WAY_WIDTH = UOP_CACHE_WAY_WIDTH;
  localparam int unsigned ERROR_WIDTH = 2 * WAYS;
  localparam int unsigned PAIR_LSB = WINDOW_OFFSET_WIDTH + 1;

  // Line state flops
  logic       [     LINES-1:0]                     line_valid_a_q;
  logic       [     LINES-1:0]                     line_valid_b_q;
  logic       [     LINES-1:0]                     line_straddle_q;
  logic       [     LINES-1:0]                     line_used_q;

  // Array ports
  tag_word_t  [ TAG_BANKS-1:0][          WAYS-1:0] tag_read_word;
  line_word_t [DATA_BANKS-1:0]                     data_read_word;

  // Lookup pipeline
  logic                                            tag_read_u0;
  logic       [ SET_WIDTH-1:0]                     tag_read_set_u0;
  logic       [DATA_BANKS-1:0]                     data_read_u1;
  logic       [DATA_BANKS-1:0][DATA_ROW_WIDTH-1:0] data_read_row_u1;
  logic                                            tag_hold_u1;
  logic       [DATA_BANKS-1:0]                     data_hold_u2;
  logic       [ SET_WIDTH-1:0]                     check_set_u2;
  logic       [      WAYS-1:0]                     error_first_set_u2;
  logic       [      WAYS-1:0]                     error_second_set_u2;
  logic       [     LINES-1:0]                     hit_lines_u2;

  // Fill
  logic                                            fill_tag_read;
  logic       [ SET_WIDTH-1:0]                     fill_tag_read_set;
  logic                                            fill_write;
  logic       [ SET_WIDTH-1:0]                     fill_write_set;
  logic       [ WAY_WIDTH-1:0]                     fill_write_way;
  tag_word_t                                       fill_tag_word;
  line_word_t                                      fill_line_word;
  logic                                            fill_write_straddle;
  logic                                            tag_port_free;
  logic                                            fill_port_request;
  logic       [DATA_BANKS-1:0]                     data_bank_free;
  logic       [      SETS-1:0]                     blocked_set;
  logic       [      SETS-1:0]                     blocked_straddle;

  // Notices
  logic                                            evict_ready_q;
  logic                                            notice_valid;
  logic       [ SET_WIDTH-2:0]                     notice_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_ready_q <= 1'b0;
    end else begin
      evict_ready_q <= 1'b1;
    end
  end

  assign ucache_l1i_evict_ready = evict_ready_q;
  assign notice_valid = l1i_ucache_evict_valid && evict_ready_q;
  assign notice_pair = l1i_ucache_evict_paddr[PAIR_LSB+:SET_WIDTH-1];

  kh_uop_cache_lookup u_lookup (
      .clk                (clk),
      .rst_n              (rst_n),
      .squash_valid       (ftq_squash.valid),
      .enable             (regs_ucache_enable),
      .fill_request       (fill_port_request),
      .lookup_valid       (fetch_ucache_lookup_valid),
      .lookup             (fetch_ucache_lookup),
      .lookup_ready       (ucache_fetch_lookup_ready),
      .result_valid       (ucache_fetch_result_valid),
      .result             (ucache_fetch_result),
      .result_ready       (fetch_ucache_result_ready),
      .result_accept      (fetch_ucache_result_accept),
      .deliver_valid      (ucache_deliver_valid),
      .deliver_uop        (ucache_deliver_uop),
      .deliver_ready      (deliver_ucache_ready),
      .tag_read_u0        (tag_read_u0),
      .tag_read_set_u0    (tag_read_set_u0),
      .tag_read_word      (tag_read_word),
      .line_valid_a       (line_valid_a_q),
      .line_valid_b       (line_valid_b_q),
      .data_read_u1       (data_read_u1),
      .data_read_row_u1   (data_read_row_u1),
      .data_read_word     (data_read_word),
      .tag_hold_u1        (tag_hold_u1),
      .data_hold_u2       (data_hold_u2),
      .check_set_u2       (check_set_u2),
      .error_first_set_u2 (error_first_set_u2),
      .error_second_set_u2(error_second_set_u2),
      .hit_lines_u2       (hit_lines_u2)
  );

  // Lookups own the ports; a fill takes what is left or asks for them
  assign tag_port_free  = !tag_read_u0 && !tag_hold_u1;
  assign data_bank_free = ~data_read_u1 & ~data_hold_u2;

  // Pass the fill lanes unmasked, because the fill already pushes nothing and drops its open line
  // in a squash cycle. A mask here would put the late squash in front of the line cutting.
  kh_uop_cache_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .squash_valid    (ftq_squash.valid),
      .flush_valid     (be_ucache_flush_valid),
      .enable          (regs_ucache_enable),
      .fill_valid      (decode_ucache_fill_valid),
      .fill_uop        (decode_ucache_fill_uop),
      .notice_valid    (notice_valid),
      .notice_pair     (notice_pair),
      .tag_port_free   (tag_port_free),
      .data_bank_free  (data_bank_free),
      .port_request    (fill_port_request),
      .tag_read        (fill_tag_read),
      .tag_read_set    (fill_tag_read_set),
      .tag_read_word   (tag_read_word),
      .line_valid_a    (line_valid_a_q),
      .line_valid_b    (line_valid_b_q),
      .line_used       (line_used_q),
      .write_valid     (fill_write),
      .write_set       (fill_write_set),
      .write_way       (fill_write_way),
      .write_tag_word  (fill_tag_word),
      .write_line_word (fill_line_word),
      .write_straddle  (fill_write_straddle),
      .blocked_set     (blocked_set),
      .blocked_straddle(blocked_straddle)
  );

  // Tag arrays: one per bank and way, banked on set bit 0
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_tag_bank
    logic                     lookup_read;
    logic [TAG_ROW_WIDTH-1:0] lookup_row;
    logic                     fill_read;

    // The lookup reads its entry set and the set after it, which for an odd entry set is in the
    // next row of bank 0
    assign lookup_read = tag_read_u0;
    assign lookup_row = (tag_read_set_u0[0] == bank[0]) ? tag_read_set_u0[SET_WIDTH-1:1]
        : tag_read_set_u0[SET_WIDTH-1:1] + TAG_ROW_WIDTH'(tag_read_set_u0[0]);
    assign fill_read = fill_tag_read && (fill_tag_read_set[0] == bank[0]);

    for (genvar way = 0; way < WAYS; way++) begin : g_tag_way
      logic write;
      assign write = fill_write && (fill_write_set[0] == bank[0]) &&
          (fill_write_way == WAY_WIDTH'(way));

      kh_ram_1rw #(
          .DEPTH(TAG_ROWS),
          .WIDTH(TAG_WORD_WIDTH)
      ) u_tag_ram (
          .clk(clk),
          .enable(lookup_read || fill_read || write),
          .write_enable(write),
          .address     (lookup_read ? lookup_row
                                    : (write ? fill_write_set[SET_WIDTH-1:1]
                                             : fill_tag_read_set[SET_WIDTH-1:1])),
          .write_data(fill_tag_word),
          .read_data(tag_read_word[bank][way])
      );
    end
  end

  // Data arrays: bank = way bit 0, row = {set, way bits 2:1}
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_data_bank
    logic write;
    assign write = fill_write && (fill_write_way[0] == bank[0]);

    kh_ram_1rw #(
        .DEPTH(DATA_ROWS),
        .WIDTH(LINE_WORD_WIDTH)
    ) u_data_ram (
        .clk(clk),
        .enable(data_read_u1[bank] || write),
        .write_enable(write && !data_read_u1[bank]),
        .address     (data_read_u1[bank] ? data_read_row_u1[bank]
                                         : {fill_write_set, fill_write_way[WAY_WIDTH-1:1]}),
        .write_data(fill_line_word),
        .read_data(data_read_word[bank])
    );
  end

  // Lines cleared this cycle
  logic [LINES-1:0] notice_clear;
  logic [LINES-1:0] error_clear;
  logic [LINES-1:0] fill_mask;

  always_comb begin
    logic [SET_WIDTH-1:0] previous_set;
    logic [SET_WIDTH-1:0] second_set;

    previous_set = {notice_pair, 1'b0} - 1'b1;
    second_set = check_set_u2 + 1'b1;
    notice_clear = '0;
    error_clear = '0;
    fill_mask = '0;
    if (notice_valid) begin
      notice_clear[{notice_pair, 1'b0}*WAYS+:2*WAYS] = '1;
      notice_clear[previous_set*WAYS+:WAYS] = line_straddle_q[previous_set*WAYS+:WAYS];
    end
    error_clear[check_set_u2*WAYS+:WAYS] = error_first_set_u2;
    error_clear[second_set*WAYS+:WAYS] = error_second_set_u2;
    fill_mask[{fill_write_set, fill_write_way}] = fill_write;
  end

  // Valid flop pairs: set by a fill, cleared by a flush, a notice or a detected error
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_a_q <= '0;
      line_valid_b_q <= '0;
    end else if (be_ucache_flush_valid) begin
      line_valid_a_q <= '0;
      line_valid_b_q <= '0;
    end else begin
      line_valid_a_q <= (line_valid_a_q | fill_mask) & ~notice_clear & ~error_clear;
      line_valid_b_q <= (line_valid_b_q | fill_mask) & ~notice_clear & ~error_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_straddle_q <= '0;
    end else if (fill_write) begin
      line_straddle_q[{fill_write_set, fill_write_way}] <= fill_write_straddle;
    end
  end

  // Not-recently-used bits; a set whose ways are all used keeps only the newest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_used_q <= '0;
    end else begin
      for (int unsigned set = 0; set < SETS; set++) begin
        logic [WAYS-1:0] touched;
        logic [WAYS-1:0] used;
        touched = hit_lines_u2[set*WAYS+:WAYS] | fill_mask[set*WAYS+:WAYS];
        used = line_used_q[set*WAYS+:WAYS] | touched;
        line_used_q[set*WAYS+:WAYS] <= (&used) ? touched : used;
      end
    end
  end

  // Detected errors: count every line, one cycle after the check
  logic [       ERROR_WIDTH-1:0] error_lines_q;
  logic [PERF_COUNTER_WIDTH-1:0] detected_error_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_lines_q <= '0;
    end else begin
      error_lines_q <= {error_second_set_u2, error_first_set_u2};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected_error_count <= '0;
    end else if (|error_lines_q) begin
      detected_error_count <= detected_error_count + PERF_COUNTER_WIDTH'($countones(error_lines_q));
    end
  end


  // Only the squash strobe, the notice's set pair and the blocking state of the fill are used here;
  // the blocking state is read by the checker.
  logic unused_inputs;
  assign unused_inputs = ^{ftq_squash.from_backend, ftq_squash.target,
                           l1i_ucache_evict_paddr[PA_WIDTH-1:PAIR_LSB+SET_WIDTH-1],
                           l1i_ucache_evict_paddr[PAIR_LSB-1:0], blocked_set, blocked_straddle};

  // Maintenance port idle
  logic unused_maint;

  assign unused_maint = ^{safety_ucache_maint};

  assign ucache_safety_report = '0;

endmodule
