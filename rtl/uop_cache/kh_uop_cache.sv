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

    // Back-end redirect, squash, flush and enable
    input logic                be_ucache_redirect_valid,
    input logic [PC_WIDTH-1:0] be_ucache_redirect_target,
    input target_fault_e       be_ucache_target_fault,
    input squash_t             ftq_squash,
    input logic                be_ucache_cache_flush,
    input logic                safety_ucache_flush_valid,
    input logic                regs_ucache_enable,
    input logic                safety_ucache_safe_state,

    // Router
    input  logic              fetch_ucache_lookup_valid,
    input  uop_cache_lookup_t fetch_ucache_lookup,
    output logic              ucache_fetch_lookup_ready,
    output logic              ucache_fetch_result_valid,
    output uop_cache_result_t ucache_fetch_result,
    input  logic              fetch_ucache_result_ready,
    input  logic              fetch_ucache_result_accept,

    // Early lookup of the restart PC
    input  logic              ftq_ucache_early_valid,
    output logic              ucache_fetch_early_ready,
    input  logic              fetch_ucache_early_take,
    input  logic              fetch_ucache_early_drop,
    input  uop_cache_lookup_t fetch_ucache_early_block,

    // Delivery
    output logic        [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_valid,
    output decode_uop_t [UOP_CACHE_PATH_WIDTH-1:0] ucache_deliver_uop,
    input  logic                                   deliver_ucache_ready,

    // Fill from the decode path
    input logic        [DECODE_WIDTH-1:0] decode_ucache_valid,
    input decode_uop_t [DECODE_WIDTH-1:0] decode_ucache_fill_uop,
    input logic                           deliver_ucache_fill_ready,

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
  logic       [      WAYS-1:0]                     tag_error_first_set_u2;
  logic       [      WAYS-1:0]                     tag_error_second_set_u2;
  logic       [      WAYS-1:0]                     line_error_first_set_u2;
  logic       [      WAYS-1:0]                     line_error_second_set_u2;
  logic       [      WAYS-1:0]                     error_first_set_u2;
  logic       [      WAYS-1:0]                     error_second_set_u2;
  logic       [     LINES-1:0]                     hit_lines_u2;
  logic                                            lookup_read_busy;

  // Fill
  logic                                            fill_tag_read;
  logic       [ SET_WIDTH-1:0]                     fill_tag_read_set;
  logic                                            fill_write;
  logic       [ SET_WIDTH-1:0]                     fill_write_set;
  logic       [ WAY_WIDTH-1:0]                     fill_write_way;
  tag_word_t                                       fill_tag_word;
  line_word_t                                      fill_line_word;
  logic                                            fill_write_straddle;
  logic                                            fill_write_move;
  logic       [ WAY_WIDTH-1:0]                     fill_old_way;
  logic                                            second_used_u2;
  logic                                            last_bank_u2;
  logic                                            short_miss_u2;
  logic       [WINDOW_OFFSET_WIDTH:1]              short_pc_u2;
  logic                                            short_second_u2;
  logic                                            short_bank_u2;
  logic       [FTQ_INDEX_WIDTH-1:0]                short_index_u2;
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

  // Arrays under test
  // While either array is offline the cache reads neither, lookups miss and fills wait.
  logic                        offline;
  logic [UOP_CACHE_ARRAYS-1:0] array_offline;

  for (genvar array = 0; array < UOP_CACHE_ARRAYS; array++) begin : g_offline
    assign array_offline[array] = safety_ucache_maint[array].offline.valid;
  end

  assign offline = |array_offline;

  // Join the squash
  squash_t squash;

  assign squash = squash_join(be_ucache_redirect_valid, be_ucache_redirect_target, ftq_squash);

  // Flush on the back end's flag or on the controller's request
  logic                    flush_valid;
  logic [DECODE_WIDTH-1:0] fill_valid;

  assign flush_valid = (be_ucache_redirect_valid && be_ucache_cache_flush) ||
      safety_ucache_flush_valid;

  // Fill from the decode lanes that delivery takes
  assign fill_valid = decode_ucache_valid & {DECODE_WIDTH{deliver_ucache_fill_ready}};

  // Look up a back-end redirect's target early when it has no target fault, outside safe state.
  // The FTQ decides for its own squash.
  logic early_valid;

  assign early_valid = be_ucache_redirect_valid ?
      be_ucache_target_fault == TARGET_FAULT_NONE && !safety_ucache_safe_state :
      ftq_ucache_early_valid;

  // Drop a held early lookup when fetch routes without it, when its lines may change, or when the
  // controller takes the arrays. A waiting fill is not a reason, because the first block after the
  // squash arrives without any help from the fill and ends the wait.
  logic early_cancel;

  assign early_cancel = fetch_ucache_early_drop || flush_valid || notice_valid || offline;

  kh_uop_cache_lookup u_lookup (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .squash_valid            (squash.valid),
      .enable                  (regs_ucache_enable),
      .offline                 (offline),
      .fill_request            (fill_port_request && !offline),
      .lookup_valid            (fetch_ucache_lookup_valid),
      .lookup                  (fetch_ucache_lookup),
      .lookup_ready            (ucache_fetch_lookup_ready),
      .early_valid             (early_valid),
      .early_pc                (squash.target),
      .early_cancel            (early_cancel),
      .early_ready             (ucache_fetch_early_ready),
      .early_take              (fetch_ucache_early_take),
      .early_block             (fetch_ucache_early_block),
      .result_valid            (ucache_fetch_result_valid),
      .result                  (ucache_fetch_result),
      .result_ready            (fetch_ucache_result_ready),
      .result_accept           (fetch_ucache_result_accept),
      .deliver_valid           (ucache_deliver_valid),
      .deliver_uop             (ucache_deliver_uop),
      .deliver_ready           (deliver_ucache_ready),
      .tag_read_u0             (tag_read_u0),
      .tag_read_set_u0         (tag_read_set_u0),
      .tag_read_word           (tag_read_word),
      .line_valid_a            (line_valid_a_q),
      .line_valid_b            (line_valid_b_q),
      .data_read_u1            (data_read_u1),
      .data_read_row_u1        (data_read_row_u1),
      .data_read_word          (data_read_word),
      .tag_hold_u1             (tag_hold_u1),
      .data_hold_u2            (data_hold_u2),
      .read_busy               (lookup_read_busy),
      .check_set_u2            (check_set_u2),
      .tag_error_first_set_u2  (tag_error_first_set_u2),
      .tag_error_second_set_u2 (tag_error_second_set_u2),
      .line_error_first_set_u2 (line_error_first_set_u2),
      .line_error_second_set_u2(line_error_second_set_u2),
      .hit_lines_u2            (hit_lines_u2),
      .second_used_u2          (second_used_u2),
      .last_bank_u2            (last_bank_u2),
      .short_miss_u2           (short_miss_u2),
      .short_pc_u2             (short_pc_u2),
      .short_second_u2         (short_second_u2),
      .short_bank_u2           (short_bank_u2),
      .short_index_u2          (short_index_u2)
  );

  assign error_first_set_u2 = tag_error_first_set_u2 | line_error_first_set_u2;

  // Remember where the last hit that ended before its block end stopped, and the data bank of its
  // last line, so that the fill places the line that continues it in the other bank
  logic                stop_valid_q;
  logic [PC_WIDTH-1:0] stop_end_pc_q;
  logic                stop_bank_q;
  logic                stop_load;

  assign stop_load = ucache_fetch_result_valid && fetch_ucache_result_ready &&
      ucache_fetch_result.hit && !ucache_fetch_result.block_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_valid_q <= 1'b0;
    end else if (flush_valid) begin
      stop_valid_q <= 1'b0;
    end else if (stop_load) begin
      stop_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stop_load) begin
      stop_end_pc_q <= ucache_fetch_result.end_pc;
      stop_bank_q   <= last_bank_u2;
    end
  end

  // Mark the line that a hit found absent, erroneous, short or in its first line's bank, so that
  // the fill keeps it ahead of other lines and out of that bank. A hit that used two lines stopped
  // at the lookup's limit, and the line after it may well be present, so it sets no mark. The fill
  // clears the mark when it queues the marked line.
  logic                want_valid_q;
  logic [PC_WIDTH-1:0] want_pc_q;
  logic                want_bank_q;
  logic                want_load;
  logic                want_taken;

  assign want_load = stop_load && !second_used_u2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      want_valid_q <= 1'b0;
    end else if (flush_valid) begin
      want_valid_q <= 1'b0;
    end else if (want_load) begin
      want_valid_q <= 1'b1;
    end else if (want_taken) begin
      want_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (want_load) begin
      want_pc_q   <= ucache_fetch_result.end_pc;
      want_bank_q <= last_bank_u2;
    end
  end

  // Write every taken result into its FTQ entry's short-line mark, which is set only for a miss at
  // a short line. Such a miss cleared its lanes in U1, so its flag needs no U2 hit.
  logic short_load;

  assign short_load = ucache_fetch_result_valid && fetch_ucache_result_ready;

  assign error_second_set_u2 = tag_error_second_set_u2 | line_error_second_set_u2;

  // Lookups own the ports; a fill takes what is left or asks for them, and waits while offline
  assign tag_port_free = !tag_read_u0 && !tag_hold_u1 && !offline;
  assign data_bank_free = ~data_read_u1 & ~data_hold_u2 & {DATA_BANKS{!offline}};

  // Pass the fill lanes unmasked, because the fill already pushes nothing and drops its open line
  // in a squash cycle. A mask here would put the late squash in front of the line cutting.
  kh_uop_cache_fill u_fill (
      .clk             (clk),
      .rst_n           (rst_n),
      .squash_valid    (squash.valid),
      .flush_valid     (flush_valid),
      .enable          (regs_ucache_enable),
      .fill_valid      (fill_valid),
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
      .write_move      (fill_write_move),
      .write_old_way   (fill_old_way),
      .stop_valid      (stop_valid_q),
      .stop_end_pc     (stop_end_pc_q),
      .stop_bank       (stop_bank_q),
      .lookup_busy     (lookup_read_busy),
      .want_valid      (want_valid_q),
      .want_pc         (want_pc_q),
      .want_bank       (want_bank_q),
      .short_load      (short_load),
      .short_index     (short_index_u2),
      .short_miss      (short_miss_u2),
      .short_pc        (short_pc_u2),
      .short_second    (short_second_u2),
      .short_bank      (short_bank_u2),
      .want_taken      (want_taken),
      .blocked_set     (blocked_set),
      .blocked_straddle(blocked_straddle)
  );

  // Maintenance requests: only writes and reads, taken while the cache uses no array
  // The fill's tag read of the last cycle is still being compared, so it counts as in use.
  logic                        fill_compare_q;
  logic                        arrays_quiet;
  logic [UOP_CACHE_ARRAYS-1:0] maint_ready;
  logic [UOP_CACHE_ARRAYS-1:0] maint_write;
  logic [UOP_CACHE_ARRAYS-1:0] maint_read;
  logic [UOP_CACHE_ARRAYS-1:0] maint_bank;
  logic                        maint_background_tag;
  logic                        maint_background_line;
  logic [   TAG_ROW_WIDTH-1:0] maint_tag_row;
  logic [  DATA_ROW_WIDTH-1:0] maint_data_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_compare_q <= 1'b0;
    end else begin
      fill_compare_q <= fill_tag_read;
    end
  end

  assign arrays_quiet = offline && !lookup_read_busy && !fill_compare_q;

  for (genvar array = 0; array < UOP_CACHE_ARRAYS; array++) begin : g_maint_take
    maint_op_e op;

    assign op = safety_ucache_maint[array].request.op;
    assign maint_ready[array] = arrays_quiet && array_offline[array] &&
        (op == MAINT_WRITE || op == MAINT_READ);
    assign maint_write[array] = safety_ucache_maint[array].request_valid && maint_ready[array] &&
        op == MAINT_WRITE;
    assign maint_read[array] = safety_ucache_maint[array].request_valid && maint_ready[array] &&
        op == MAINT_READ;
    assign maint_bank[array] = safety_ucache_maint[array].request.bank[0];
  end

  assign maint_background_tag  = safety_ucache_maint[0].request.background;
  assign maint_background_line = safety_ucache_maint[1].request.background;
  assign maint_tag_row         = safety_ucache_maint[0].request.row[TAG_ROW_WIDTH-1:0];
  assign maint_data_row        = safety_ucache_maint[1].request.row[DATA_ROW_WIDTH-1:0];

  // Tag arrays: one per bank and way, banked on set bit 0
  // A maintenance row is one row of all eight way arrays of a bank.
  for (genvar bank = 0; bank < TAG_BANKS; bank++) begin : g_tag_bank
    logic                     lookup_read;
    logic [TAG_ROW_WIDTH-1:0] lookup_row;
    logic                     fill_read;
    logic                     maint_use;

    // The lookup reads its entry set and the set after it, which for an odd entry set is in the
    // next row of bank 0
    assign lookup_read = tag_read_u0;
    assign lookup_row = (tag_read_set_u0[0] == bank[0]) ? tag_read_set_u0[SET_WIDTH-1:1]
        : tag_read_set_u0[SET_WIDTH-1:1] + TAG_ROW_WIDTH'(tag_read_set_u0[0]);
    assign fill_read = fill_tag_read && (fill_tag_read_set[0] == bank[0]);
    assign maint_use = (maint_write[0] || maint_read[0]) && (maint_bank[0] == bank[0]);

    for (genvar way = 0; way < WAYS; way++) begin : g_tag_way
      logic                     write;
      logic [TAG_ROW_WIDTH-1:0] address;

      assign write = fill_write && (fill_write_set[0] == bank[0]) &&
          (fill_write_way == WAY_WIDTH'(way));

      // Lookups and fills leave the arrays alone while offline, so the offline level alone steers
      // the address and data to maintenance and the request's decode reaches only the enables
      always_comb begin
        if (offline) begin
          address = maint_tag_row;
        end else if (lookup_read) begin
          address = lookup_row;
        end else if (write) begin
          address = fill_write_set[SET_WIDTH-1:1];
        end else begin
          address = fill_tag_read_set[SET_WIDTH-1:1];
        end
      end

      kh_ram_1rw #(
          .DEPTH(TAG_ROWS),
          .WIDTH(TAG_WORD_WIDTH)
      ) u_tag_ram (
          .clk         (clk),
          .enable      (maint_use || lookup_read || fill_read || write),
          .write_enable(maint_write[0] || write),
          .address     (address),
          .write_data  (offline ? {TAG_WORD_WIDTH{maint_background_tag}} : fill_tag_word),
          .read_data   (tag_read_word[bank][way])
      );
    end
  end

  // Data arrays: bank = way bit 0, row = {set, way bits 2:1}
  for (genvar bank = 0; bank < DATA_BANKS; bank++) begin : g_data_bank
    logic                      write;
    logic                      maint_use;
    logic [DATA_ROW_WIDTH-1:0] address;

    assign write = fill_write && (fill_write_way[0] == bank[0]);
    assign maint_use = (maint_write[1] || maint_read[1]) && (maint_bank[1] == bank[0]);

    always_comb begin
      if (offline) begin
        address = maint_data_row;
      end else if (data_read_u1[bank]) begin
        address = data_read_row_u1[bank];
      end else begin
        address = {fill_write_set, fill_write_way[WAY_WIDTH-1:1]};
      end
    end

    kh_ram_1rw #(
        .DEPTH(DATA_ROWS),
        .WIDTH(LINE_WORD_WIDTH)
    ) u_data_ram (
        .clk         (clk),
        .enable      (maint_use || data_read_u1[bank] || write),
        .write_enable(maint_write[1] || (write && !data_read_u1[bank])),
        .address     (address),
        .write_data  (offline ? {LINE_WORD_WIDTH{maint_background_line}} : fill_line_word),
        .read_data   (data_read_word[bank])
    );
  end

  // Maintenance reads: the row comes out of the arrays in the next cycle, where it is compared with
  // its background, and the response follows from flops
  logic            [UOP_CACHE_ARRAYS-1:0]                       maint_read_valid_q;
  logic            [UOP_CACHE_ARRAYS-1:0]                       maint_read_background_q;
  logic            [UOP_CACHE_ARRAYS-1:0][MAINT_BANK_WIDTH-1:0] maint_read_bank_q;
  logic            [UOP_CACHE_ARRAYS-1:0][ MAINT_ROW_WIDTH-1:0] maint_read_row_q;
  logic            [UOP_CACHE_ARRAYS-1:0]                       maint_mismatch;
  logic            [UOP_CACHE_ARRAYS-1:0][    MAINT_GROUPS-1:0] maint_groups;
  logic            [UOP_CACHE_ARRAYS-1:0][ MAINT_BIT_WIDTH-1:0] maint_bit;
  logic            [UOP_CACHE_ARRAYS-1:0]                       maint_response_valid_q;
  maint_response_t [UOP_CACHE_ARRAYS-1:0]                       maint_response_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_read_valid_q <= '0;
    end else begin
      maint_read_valid_q <= maint_read;
    end
  end

  for (genvar array = 0; array < UOP_CACHE_ARRAYS; array++) begin : g_maint_read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        maint_read_background_q[array] <= 1'b0;
        maint_read_bank_q[array]       <= '0;
        maint_read_row_q[array]        <= '0;
      end else if (maint_read[array]) begin
        maint_read_background_q[array] <= safety_ucache_maint[array].request.background;
        maint_read_bank_q[array]       <= safety_ucache_maint[array].request.bank;
        maint_read_row_q[array]        <= safety_ucache_maint[array].request.row;
      end
    end
  end

  kh_uop_cache_compare #(
      .WIDTH (WAYS * TAG_WORD_WIDTH),
      .GROUPS(WAYS)
  ) u_tag_compare (
      .row       (tag_read_word[maint_read_bank_q[0][0]]),
      .background(maint_read_background_q[0]),
      .mismatch  (maint_mismatch[0]),
      .groups    (maint_groups[0]),
      .bit_index (maint_bit[0])
  );

  kh_uop_cache_compare #(
      .WIDTH (LINE_WORD_WIDTH),
      .GROUPS(1)
  ) u_line_compare (
      .row       (data_read_word[maint_read_bank_q[1][0]]),
      .background(maint_read_background_q[1]),
      .mismatch  (maint_mismatch[1]),
      .groups    (maint_groups[1]),
      .bit_index (maint_bit[1])
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_response_valid_q <= '0;
    end else begin
      maint_response_valid_q <= maint_read_valid_q;
    end
  end

  for (genvar array = 0; array < UOP_CACHE_ARRAYS; array++) begin : g_maint_response
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        maint_response_q[array] <= '0;
      end else if (maint_read_valid_q[array]) begin
        maint_response_q[array].op              <= MAINT_READ;
        maint_response_q[array].bank            <= maint_read_bank_q[array];
        maint_response_q[array].row             <= maint_read_row_q[array];
        maint_response_q[array].mismatch        <= maint_mismatch[array];
        maint_response_q[array].mismatch_groups <= maint_groups[array];
        maint_response_q[array].mismatch_bit    <= maint_bit[array];
      end
    end
  end

  // Lines cleared this cycle
  logic [LINES-1:0] notice_clear;
  logic [LINES-1:0] error_clear;
  logic [LINES-1:0] offline_clear;
  logic [LINES-1:0] fill_mask;
  logic [LINES-1:0] move_clear;

  // Lines of the rows under test: a tag bank holds every way of the sets with set bit 0 equal to
  // the bank, and a 64-row data slice the ways with way bit 0 equal to the bank of the sets with
  // set bit 4 equal to the slice
  always_comb begin
    offline_clear = '0;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (array_offline[0] && set[0] == safety_ucache_maint[0].offline.bank[0]) begin
          offline_clear[set*WAYS+way] = 1'b1;
        end
        if (array_offline[1] && way[0] == safety_ucache_maint[1].offline.bank[0] &&
            set[SET_WIDTH-1] == safety_ucache_maint[1].offline.slice[0]) begin
          offline_clear[set*WAYS+way] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [SET_WIDTH-1:0] previous_set;
    logic [SET_WIDTH-1:0] second_set;

    previous_set = {notice_pair, 1'b0} - 1'b1;
    second_set = check_set_u2 + 1'b1;
    notice_clear = '0;
    error_clear = '0;
    fill_mask = '0;
    move_clear = '0;
    if (notice_valid) begin
      notice_clear[{notice_pair, 1'b0}*WAYS+:2*WAYS] = '1;
      notice_clear[previous_set*WAYS+:WAYS] = line_straddle_q[previous_set*WAYS+:WAYS];
      if (fill_write && fill_write_straddle && fill_write_set == previous_set) begin
        notice_clear[{previous_set, fill_write_way}] = 1'b1;
      end
    end
    error_clear[check_set_u2*WAYS+:WAYS] = error_first_set_u2;
    error_clear[second_set*WAYS+:WAYS] = error_second_set_u2;
    fill_mask[{fill_write_set, fill_write_way}] = fill_write;
    move_clear[{fill_write_set, fill_old_way}] = fill_write && fill_write_move;
  end

  // Valid flop pairs: set by a fill, cleared by a flush, a notice, a detected error or a move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_a_q <= '0;
      line_valid_b_q <= '0;
    end else if (flush_valid) begin
      line_valid_a_q <= '0;
      line_valid_b_q <= '0;
    end else begin
      line_valid_a_q <= (line_valid_a_q | fill_mask) & ~notice_clear & ~error_clear &
          ~offline_clear & ~move_clear;
      line_valid_b_q <= (line_valid_b_q | fill_mask) & ~notice_clear & ~error_clear &
          ~offline_clear & ~move_clear;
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

  // Detected errors: report tag and line errors apart and count every line, one cycle after the
  // check. A line with a tag error is reported with the tags only, so each line counts once.
  logic [       ERROR_WIDTH-1:0] tag_error_lines_q;
  logic [       ERROR_WIDTH-1:0] line_error_lines_q;
  logic [       ERROR_WIDTH-1:0] error_lines_q;
  logic [         SET_WIDTH-1:0] error_set_q;
  logic [PERF_COUNTER_WIDTH-1:0] detected_error_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_error_lines_q  <= '0;
      line_error_lines_q <= '0;
      error_set_q        <= '0;
    end else begin
      tag_error_lines_q  <= {tag_error_second_set_u2, tag_error_first_set_u2};
      line_error_lines_q <= {line_error_second_set_u2, line_error_first_set_u2};
      error_set_q        <= check_set_u2;
    end
  end

  assign error_lines_q = tag_error_lines_q | line_error_lines_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detected_error_count <= '0;
    end else if (|error_lines_q) begin
      detected_error_count <= detected_error_count + PERF_COUNTER_WIDTH'($countones(error_lines_q));
    end
  end

  // Reports to the controller, tags first
  logic [UOP_CACHE_ARRAYS-1:0][ERROR_WIDTH-1:0] report_lines;

  assign report_lines[0] = tag_error_lines_q;
  assign report_lines[1] = line_error_lines_q;

  for (genvar array = 0; array < UOP_CACHE_ARRAYS; array++) begin : g_report
    always_comb begin
      ucache_safety_report[array]                = '0;
      ucache_safety_report[array].request_ready  = maint_ready[array];
      ucache_safety_report[array].response_valid = maint_response_valid_q[array];
      ucache_safety_report[array].response       = maint_response_q[array];
      ucache_safety_report[array].offline_ready  = array_offline[array] && arrays_quiet;
      ucache_safety_report[array].error.valid    = |report_lines[array];
      ucache_safety_report[array].error.index    = ERROR_INDEX_WIDTH'(error_set_q);
      ucache_safety_report[array].error.detected = ERROR_UNITS'(report_lines[array]);
    end
  end

  // Only the squash strobe and target, the notice's set pair and the blocking state of the fill are
  // used here; the blocking state is read by the checker.
  logic unused_inputs;
  assign unused_inputs = ^{ftq_squash.from_backend, squash.from_backend,
                           l1i_ucache_evict_paddr[PA_WIDTH-1:PAIR_LSB+SET_WIDTH-1],
                           l1i_ucache_evict_paddr[PAIR_LSB-1:0], blocked_set, blocked_straddle};

  // Runs of the cache arrays are never forced, and banks and slices need only their low bits
  logic unused_maint;

  assign unused_maint = ^{safety_ucache_maint[0].request.forced,
                          safety_ucache_maint[0].request.all_banks,
                          safety_ucache_maint[0].request.bank[MAINT_BANK_WIDTH-1:1],
                          safety_ucache_maint[0].request.row[MAINT_ROW_WIDTH-1:TAG_ROW_WIDTH],
                          safety_ucache_maint[0].offline.bank[MAINT_BANK_WIDTH-1:1],
                          safety_ucache_maint[0].offline.slice,
                          safety_ucache_maint[1].request.forced,
                          safety_ucache_maint[1].request.all_banks,
                          safety_ucache_maint[1].request.bank[MAINT_BANK_WIDTH-1:1],
                          safety_ucache_maint[1].request.row[MAINT_ROW_WIDTH-1:DATA_ROW_WIDTH],
                          safety_ucache_maint[1].offline.bank[MAINT_BANK_WIDTH-1:1],
                          safety_ucache_maint[1].offline.slice[MAINT_SLICE_WIDTH-1:1]};

endmodule
