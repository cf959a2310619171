// Micro-op cache fill buffer

module kh_uop_cache_fill
  import kh_pkg::*;
  import kh_uop_cache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Squash, flush and enable
    input logic squash_valid,
    input logic flush_valid,
    input logic enable,

    // Uops taken by delivery from decode
    input logic        [DECODE_WIDTH-1:0] fill_valid,
    input decode_uop_t [DECODE_WIDTH-1:0] fill_uop,

    // Eviction notice
    input logic                           notice_valid,
    input logic [UOP_CACHE_SET_WIDTH-2:0] notice_pair,

    // Free ports this cycle, and a request for them
    input  logic                  tag_port_free,
    input  logic [DATA_BANKS-1:0] data_bank_free,
    output logic                  port_request,

    // Tag read for the way choice
    output logic                                                    tag_read,
    output logic      [UOP_CACHE_SET_WIDTH-1:0]                     tag_read_set,
    input  tag_word_t [          TAG_BANKS-1:0][UOP_CACHE_WAYS-1:0] tag_read_word,

    // Line state
    input logic [LINES-1:0] line_valid_a,
    input logic [LINES-1:0] line_valid_b,
    input logic [LINES-1:0] line_used,

    // Line write
    output logic                                 write_valid,
    output logic       [UOP_CACHE_SET_WIDTH-1:0] write_set,
    output logic       [UOP_CACHE_WAY_WIDTH-1:0] write_way,
    output tag_word_t                            write_tag_word,
    output line_word_t                           write_line_word,
    output logic                                 write_straddle,
    output logic                                 write_move,
    output logic       [UOP_CACHE_WAY_WIDTH-1:0] write_old_way,

    // End and data bank of the last hit that stopped before its block end, and lookups in flight
    input logic                stop_valid,
    input logic [PC_WIDTH-1:0] stop_end_pc,
    input logic                stop_bank,
    input logic                lookup_busy,

    // Start of the line whose absence stopped the last such hit, and its line taken into the queue
    input  logic                want_valid,
    input  logic [PC_WIDTH-1:0] want_pc,
    input  logic                want_bank,
    output logic                want_taken,

    // Result taken by the router, with its FTQ entry, and whether it missed at a short line: the
    // PC bits 5:1 of the line that ends the miss, whether that is the second line, and the first
    // line's bank
    input logic                                  short_load,
    input logic [       FTQ_INDEX_WIDTH-1:0]     short_index,
    input logic                                  short_miss,
    input logic [WINDOW_OFFSET_WIDTH:1]          short_pc,
    input logic                                  short_second,
    input logic                                  short_bank,

    // Sets closed to fills until the next squash
    output logic [UOP_CACHE_SETS-1:0] blocked_set,
    output logic [UOP_CACHE_SETS-1:0] blocked_straddle
);

  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned SET_WIDTH = UOP_CACHE_SET_WIDTH;
  localparam int unsigned WAY_WIDTH = UOP_CACHE_WAY_WIDTH;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned PATIENCE = 8;
  localparam int unsigned PATIENCE_WIDTH = $clog2(PATIENCE + 1);
  localparam logic [END_WIDTH-1:0] WINDOW_END = END_WIDTH'(WINDOW_HALFWORDS);

  typedef struct packed {
    logic [WINDOW_WIDTH-1:0]         window;
    logic [HALFWORD_INDEX_WIDTH-1:0] offset;
    logic [COUNT_WIDTH-1:0]          count;
    logic [END_WIDTH-1:0]            end_halfword;
    logic [EPOCH_WIDTH-1:0]          epoch;
    logic                            wanted;
    logic                            want_avoid;
    logic                            want_bank;
    line_slots_t                     slots;
  } fill_line_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE    = 2'd0,
    ENGINE_COMPARE = 2'd1,
    ENGINE_CHOSEN  = 2'd2
  } engine_state_e;

  logic [EPOCH_WIDTH-1:0] epoch_q;

  // Match a set against the notice of this cycle: the pair and the set before it. The set is
  // compared with the pair rather than looked up in a decoded set mask, because the notice comes
  // late in the cycle and the compare with a flopped set is the shorter path.
  function automatic logic notice_names(input logic valid, input logic [SET_WIDTH-2:0] pair,
                                        input logic [SET_WIDTH-1:0] set);
    logic [SET_WIDTH-2:0] next_pair;
    next_pair = set[SET_WIDTH-1:1] + 1'b1;
    return valid && ((set[SET_WIDTH-1:1] == pair) || (set[0] && next_pair == pair));
  endfunction

  // Fill epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (flush_valid) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  // Block the notice's sets until the next squash
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_set      <= '0;
      blocked_straddle <= '0;
    end else begin
      logic [UOP_CACHE_SETS-1:0] set_next;
      logic [UOP_CACHE_SETS-1:0] straddle_next;

      set_next      = squash_valid ? '0 : blocked_set;
      straddle_next = squash_valid ? '0 : blocked_straddle;
      if (notice_valid) begin
        set_next[{notice_pair, 1'b0}]           = 1'b1;
        set_next[{notice_pair, 1'b1}]           = 1'b1;
        straddle_next[{notice_pair, 1'b0}-1'b1] = 1'b1;
      end
      blocked_set      <= set_next;
      blocked_straddle <= straddle_next;
    end
  end

  // Keep a short-line mark for each FTQ entry, written by every result the router takes, so that
  // each block that missed at a short line has its longer line marked until its own decode. One
  // shared mark would be overwritten by the blocks routed in the meantime.
  typedef struct packed {
    logic [WINDOW_OFFSET_WIDTH:1] pc;
    logic                         second;
    logic                         bank;
  } short_mark_t;

  logic        [FTQ_DEPTH-1:0] short_mark_valid_q;
  short_mark_t [FTQ_DEPTH-1:0] short_mark_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_mark_valid_q <= '0;
    end else if (squash_valid || flush_valid) begin
      short_mark_valid_q <= '0;
    end else if (short_load) begin
      short_mark_valid_q[short_index] <= short_miss;
    end
  end

  always_ff @(posedge clk) begin
    if (short_load) begin
      short_mark_q[short_index] <= '{pc: short_pc, second: short_second, bank: short_bank};
    end
  end

  // Per-lane facts, independent of the line being built
  logic       [DECODE_WIDTH-1:0]                lane_eligible;
  logic       [DECODE_WIDTH-1:0]                lane_window_end;
  logic       [DECODE_WIDTH-1:0]                lane_taken_end;
  logic       [DECODE_WIDTH-1:0]                lane_follows;
  logic       [DECODE_WIDTH-1:0]                lane_stop_wanted;
  logic       [DECODE_WIDTH-1:0]                lane_short_wanted;
  logic       [DECODE_WIDTH-1:0]                lane_wanted;
  logic       [DECODE_WIDTH-1:0]                lane_want_avoid;
  logic       [DECODE_WIDTH-1:0]                lane_want_bank;
  logic       [DECODE_WIDTH-1:0][ PC_WIDTH-1:0] lane_next_pc;
  logic       [DECODE_WIDTH-1:0][END_WIDTH-1:0] lane_end;
  slot_t      [DECODE_WIDTH-1:0]                lane_slot;
  logic                                         open_valid_q;
  logic                                         open_dead_q;
  fill_line_t                                   open_line_q;
  logic       [    PC_WIDTH-1:0]                open_next_pc_q;

  for (genvar lane = 0; lane < DECODE_WIDTH; lane++) begin : g_lane
    uop_t uop;
    logic unused_fields;

    assign uop = fill_uop[lane].uop;
    assign lane_eligible[lane] = !fill_uop[lane].segment_end_only && !fill_uop[lane].refetch &&
        !uop.trap;
    assign lane_end[lane] = END_WIDTH'(uop.pc[WINDOW_OFFSET_WIDTH-1:1]) +
        (uop.compressed ? END_WIDTH'(1) : END_WIDTH'(2));
    assign lane_next_pc[lane] = uop.pc + (uop.compressed ? PC_WIDTH'(2) : PC_WIDTH'(4));
    assign lane_window_end[lane] = lane_end[lane] >= WINDOW_END;
    assign lane_taken_end[lane] = uop.last_in_block && uop.pred_taken;

    // Mark a line that opens where a hit stopped for want of it, or where its block's lookup
    // missed at a short line
    assign lane_stop_wanted[lane] = want_valid && (uop.pc == want_pc);
    assign lane_short_wanted[lane] = short_mark_valid_q[uop.ftq_index] &&
        (uop.pc[WINDOW_OFFSET_WIDTH:1] == short_mark_q[uop.ftq_index].pc);
    assign lane_wanted[lane] = lane_stop_wanted[lane] || lane_short_wanted[lane];
    assign lane_want_avoid[lane] = lane_stop_wanted[lane] || short_mark_q[uop.ftq_index].second;
    assign lane_want_bank[lane] = lane_stop_wanted[lane] ? want_bank :
                                                           short_mark_q[uop.ftq_index].bank;

    // Prediction, trap and block fields are not stored
    assign unused_fields = ^{fill_uop[lane].segment_last, fill_uop[lane].next_pc,
                             uop.pred_target, uop.trap_cause, uop.tval};

    // Sequential successor of the lane before, or of the open line for lane 0
    if (lane == 0) begin : g_first
      assign lane_follows[lane] = uop.pc == open_next_pc_q;
    end else begin : g_next
      assign lane_follows[lane] = uop.pc == lane_next_pc[lane-1];
    end

    always_comb begin
      lane_slot[lane]            = '0;
      lane_slot[lane].offset     = uop.pc[WINDOW_OFFSET_WIDTH-1:1];
      lane_slot[lane].compressed = uop.compressed;
      lane_slot[lane].inst       = uop.inst;
      lane_slot[lane].op         = uop.op;
      lane_slot[lane].fn         = uop.fn;
      lane_slot[lane].word       = uop.word;
      lane_slot[lane].use_imm    = uop.use_imm;
      lane_slot[lane].rd         = uop.rd;
      lane_slot[lane].rs1        = uop.rs1;
      lane_slot[lane].rs2        = uop.rs2;
      lane_slot[lane].rs3        = uop.rs3;
      lane_slot[lane].imm        = uop.imm;
      lane_slot[lane].cfi        = uop.cfi;
    end
  end

  // Cut the lanes into lines. The first wanted line closed this cycle is pushed, else the first
  // line closed, so that a line the cache may already hold does not take the intake from the line
  // that ends a stop or a miss.
  logic                          line_valid_f0;
  logic                          line_dead_f0;
  fill_line_t                    line_f0;
  logic                          push_found_f0;
  logic                          push_dead_f0;
  fill_line_t                    push_line_f0;
  logic       [DECODE_WIDTH-1:0] joins_f0;

  always_comb begin
    line_valid_f0 = open_valid_q;
    line_dead_f0  = open_dead_q;
    line_f0       = open_line_q;
    push_found_f0 = 1'b0;
    push_dead_f0  = 1'b0;
    push_line_f0  = '0;
    for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
      joins_f0[lane] = 1'b0;
      if (fill_valid[lane]) begin
        joins_f0[lane] = line_valid_f0 && lane_eligible[lane] && lane_follows[lane];

        // Close the line before a uop that does not continue it. A line cut before a uop that is
        // never cached stays short on every pass, so it gives up its precedence to keep a line
        // that recurs there from taking the queue on every pass.
        if (line_valid_f0 && !joins_f0[lane]) begin
          if (!lane_eligible[lane]) line_f0.wanted = 1'b0;
          if (!push_found_f0 || (line_f0.wanted && !push_line_f0.wanted)) begin
            push_found_f0 = 1'b1;
            push_dead_f0  = line_dead_f0;
            push_line_f0  = line_f0;
          end
          line_valid_f0 = 1'b0;
        end

        if (lane_eligible[lane]) begin
          if (!joins_f0[lane]) begin
            line_valid_f0 = 1'b1;
            line_dead_f0 = 1'b0;
            line_f0 = '0;
            line_f0.window = fill_uop[lane].uop.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];
            line_f0.offset = fill_uop[lane].uop.pc[WINDOW_OFFSET_WIDTH-1:1];
            line_f0.epoch = epoch_q;
            line_f0.wanted = lane_wanted[lane];
            line_f0.want_avoid = lane_want_avoid[lane];
            line_f0.want_bank = lane_want_bank[lane];
          end
          line_f0.slots[line_f0.count] = lane_slot[lane];
          line_f0.count = line_f0.count + 1'b1;
          line_f0.end_halfword = lane_end[lane];

          // Close after six uops, at the window end, or at a predicted-taken block end
          if ((line_f0.count == COUNT_WIDTH'(LINE_UOPS)) || lane_window_end[lane] ||
              lane_taken_end[lane]) begin
            if (!push_found_f0 || (line_f0.wanted && !push_line_f0.wanted)) begin
              push_found_f0 = 1'b1;
              push_dead_f0  = line_dead_f0;
              push_line_f0  = line_f0;
            end
            line_valid_f0 = 1'b0;
          end
        end
      end
    end
  end

  // Match the open and closed lines against the notice
  logic notice_open;
  logic notice_push;

  assign notice_open = notice_names(notice_valid, notice_pair, line_f0.window[SET_WIDTH-1:0]);
  assign notice_push = notice_names(notice_valid, notice_pair, push_line_f0.window[SET_WIDTH-1:0]);

  // Open line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_dead_q  <= 1'b0;
    end else if (squash_valid || flush_valid) begin
      open_valid_q <= 1'b0;
      open_dead_q  <= 1'b0;
    end else begin
      open_valid_q <= line_valid_f0;
      open_dead_q  <= line_dead_f0 || notice_open;
    end
  end

  always_ff @(posedge clk) begin
    if (line_valid_f0) begin
      open_line_q <= line_f0;
    end
  end

  // Expected PC of the next uop of the open line; lane 0 of the next cycle compares with it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_next_pc_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
        if (fill_valid[lane]) open_next_pc_q <= lane_next_pc[lane];
      end
    end
  end

  // Line queue
  logic          [QUEUE_DEPTH-1:0] queue_valid_q;
  fill_line_t    [QUEUE_DEPTH-1:0] queue_line_q;
  fill_line_t                      head;
  logic                            push;
  logic                            pop;
  logic                            head_drop;
  logic                            head_skip;
  logic                            tail_replace;
  logic          [QUEUE_DEPTH-1:0] queue_keep;
  engine_state_e                   engine_q;
  logic          [  WAY_WIDTH-1:0] chosen_way_q;
  logic          [  WAY_WIDTH-1:0] choice_way;
  logic          [  WAY_WIDTH-1:0] way;
  logic                            chosen_move_q;
  logic                            choice_move;
  logic          [  WAY_WIDTH-1:0] chosen_old_way_q;
  logic          [  WAY_WIDTH-1:0] choice_old_way;
  logic                            choice_present;
  tag_entry_t                      head_entry;
  logic          [  SET_WIDTH-1:0] head_set;
  logic                            last_valid_q;
  logic          [   PC_WIDTH-1:0] last_end_pc_q;
  logic                            last_bank_q;
  logic          [   PC_WIDTH-1:0] head_pc;
  logic          [   PC_WIDTH-1:0] head_end_pc;

  assign head = queue_line_q[0];

  assign head_set = head.window[SET_WIDTH-1:0];
  assign head_pc = {head.window, head.offset, 1'b0};
  assign head_end_pc = {head.window, {WINDOW_OFFSET_WIDTH{1'b0}}} +
      PC_WIDTH'({head.end_halfword, 1'b0});

  assign push = push_found_f0 && !push_dead_f0 && enable && !squash_valid && !flush_valid &&
      !blocked_set[push_line_f0.window[SET_WIDTH-1:0]] &&
      !notice_push &&
      !((push_line_f0.end_halfword > WINDOW_END) &&
        blocked_straddle[push_line_f0.window[SET_WIDTH-1:0]]);

  // Let a wanted line take a full queue's tail from a line that is not wanted. The tail never has
  // a tag read in progress. The enable leaves out the late push conditions, so a replacing line
  // that is then not pushed loses the tail, which costs only a refill.
  assign tail_replace = push_found_f0 && push_line_f0.wanted && !queue_line_q[1].wanted;

  // Use each mark once, and clear it only for its own line, since a later stop may have moved it
  assign want_taken = push && push_line_f0.wanted && (!(&queue_keep) || tail_replace) &&
      ({push_line_f0.window, push_line_f0.offset, 1'b0} == want_pc);

  always_comb begin
    for (int unsigned entry = 0; entry < QUEUE_DEPTH; entry++) begin
      queue_keep[entry] = queue_valid_q[entry] &&
          !notice_names(notice_valid, notice_pair, queue_line_q[entry].window[SET_WIDTH-1:0]);
    end
    if (pop) queue_keep[0] = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else if (flush_valid) begin
      queue_valid_q <= '0;
    end else begin
      unique case ({
        queue_keep[1], queue_keep[0]
      })
        2'b11:   queue_valid_q <= {!tail_replace || push, 1'b1};
        2'b00:   queue_valid_q <= {1'b0, push};
        default: queue_valid_q <= {push, 1'b1};
      endcase
    end
  end

  // Load the free slot with the line closed this cycle, pushed or not. The valid bits decide, so
  // the late push decision stays off the wide enables.
  always_ff @(posedge clk) begin
    unique case ({
      queue_keep[1], queue_keep[0]
    })
      2'b11:   if (tail_replace) queue_line_q[1] <= push_line_f0;
      2'b01:   queue_line_q[1] <= push_line_f0;
      2'b10: begin
        queue_line_q[0] <= queue_line_q[1];
        queue_line_q[1] <= push_line_f0;
      end
      default: queue_line_q[0] <= push_line_f0;
    endcase
  end

  // Pick a free way, else one not recently used, else the first, among the allowed ways
  function automatic logic [WAY_WIDTH-1:0] pick_way(
      input logic [WAYS-1:0] allowed, input logic [WAYS-1:0] present, input logic [WAYS-1:0] used);
    if ((allowed & ~present) != '0) return way_index(first_way(allowed & ~present));
    if ((allowed & ~used) != '0) return way_index(first_way(allowed & ~used));
    return way_index(first_way(allowed));
  endfunction

  // Choose the way: the line with the same entry PC, else a free way, else one not recently used.
  // A line that continues the previous write, or the last hit that stopped before its block end,
  // avoids the data bank of that line, so that one lookup reads both. A copy with the same entry PC
  // in the avoided bank moves: the line goes to the other bank and the copy is cleared in the write
  // cycle. Rewriting the copy in place would keep both lines in one bank for good.
  localparam logic [WAYS-1:0] EVEN_WAYS = {(WAYS / 2) {2'b01}};
  localparam logic [WAYS-1:0] ODD_WAYS = {(WAYS / 2) {2'b10}};

  always_comb begin
    tag_entry_t [     WAYS-1:0] entry;
    logic       [     WAYS-1:0] present;
    logic       [     WAYS-1:0] match;
    logic       [     WAYS-1:0] allowed;
    logic       [     WAYS-1:0] used;
    logic       [     WAYS-1:0] same_line;
    logic       [WAY_WIDTH-1:0] copy_way;
    logic       [WAY_WIDTH-1:0] other_way;
    logic                       after_write;
    logic                       after_stop;
    logic                       constrained;
    logic                       marked_avoid;
    logic                       avoid_bank;

    // A marked line keeps the bank of its own stop or miss, which later stops can overwrite in
    // stop_bank. A line marked by a miss at a short first line keeps no bank.
    after_write  = last_valid_q && (last_end_pc_q == head_pc);
    after_stop   = stop_valid && (stop_end_pc == head_pc);
    marked_avoid = head.wanted && head.want_avoid;
    constrained  = after_write || after_stop || marked_avoid;
    avoid_bank   = after_write ? last_bank_q : (marked_avoid ? head.want_bank : stop_bank);
    for (int unsigned index = 0; index < WAYS; index++) begin
      entry[index] = tag_entry_t'(tag_read_word[head_set[0]][index][TAG_DATA_WIDTH-1:0]);
      present[index] = line_valid_a[head_set*WAYS+index] || line_valid_b[head_set*WAYS+index];
      match[index] = present[index] &&
          (entry[index].high == head.window[WINDOW_WIDTH-1:SET_WIDTH]) &&
          (entry[index].offset == head.offset);
      allowed[index] = !constrained || (index[0] != avoid_bank);
      same_line[index] = match[index] && line_valid_a[head_set*WAYS+index] &&
          line_valid_b[head_set*WAYS+index] && (entry[index].end_halfword >= head.end_halfword);
    end
    used = line_used[head_set*WAYS+:WAYS];

    // Pick the way of a moved line in parallel with the tag compare
    other_way = avoid_bank ? pick_way(EVEN_WAYS, present, used) : pick_way(ODD_WAYS, present, used);

    copy_way = way_index(first_way(match));
    choice_old_way = copy_way;
    choice_move = (match != '0) && constrained && (copy_way[0] == avoid_bank);
    choice_present = ((same_line & first_way(match)) != '0) && !choice_move;
    if (match == '0) begin
      choice_way = pick_way(allowed, present, used);
    end else if (choice_move) begin
      choice_way = other_way;
    end else begin
      choice_way = copy_way;
    end
  end

  assign way = (engine_q == ENGINE_COMPARE) ? choice_way : chosen_way_q;
  assign write_move = (engine_q == ENGINE_COMPARE) ? choice_move : chosen_move_q;
  assign write_old_way = (engine_q == ENGINE_COMPARE) ? choice_old_way : chosen_old_way_q;

  // Drop a head that can no longer be written
  // A notice of this cycle drops the head from the queue but does not stop its write, so that the
  // eviction input stays off the array enables. The notice clears the written line's valid flops.
  logic head_stale;
  logic notice_head;

  assign head_stale = queue_valid_q[0] &&
      (!enable || (head.epoch != epoch_q) || blocked_set[head_set] ||
       ((head.end_halfword > WINDOW_END) && blocked_straddle[head_set]));
  assign notice_head = notice_names(notice_valid, notice_pair, head_set);
  assign head_drop = head_stale || (queue_valid_q[0] && notice_head);

  // A move waits until no lookup in U1 or U2 can still hit the copy it clears
  assign write_valid = queue_valid_q[0] && !head_stale && !flush_valid && !head_skip &&
      (engine_q != ENGINE_IDLE) && tag_port_free && data_bank_free[way[0]] &&
      !(write_move && lookup_busy);
  // Pop a head that the set already holds, equal or longer, in its compare cycle without a write.
  // Lines with one entry PC decode the same bytes, so a shorter line is a prefix of a longer one.
  assign head_skip = queue_valid_q[0] && !head_stale && !flush_valid &&
      (engine_q == ENGINE_COMPARE) && choice_present;

  assign pop = write_valid || head_drop || head_skip;

  assign tag_read = queue_valid_q[0] && !head_stale && (engine_q == ENGINE_IDLE) && tag_port_free;
  assign tag_read_set = head_set;

  // Ask the lookups for the ports once the head has waited too long.
  // A held lookup keeps the tag port busy, so while lookups run ahead of the router the head would
  // never see a free cycle and every later line would be dropped at the full queue.
  logic [PATIENCE_WIDTH-1:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_count_q <= '0;
    end else if (flush_valid || !queue_valid_q[0] || pop) begin
      wait_count_q <= '0;
    end else if (wait_count_q != PATIENCE_WIDTH'(PATIENCE)) begin
      wait_count_q <= wait_count_q + 1'b1;
    end
  end

  assign port_request = wait_count_q == PATIENCE_WIDTH'(PATIENCE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
    end else if (flush_valid || !queue_keep[0]) begin
      engine_q <= ENGINE_IDLE;
    end else if (tag_read) begin
      engine_q <= ENGINE_COMPARE;
    end else if (engine_q == ENGINE_COMPARE) begin
      engine_q <= ENGINE_CHOSEN;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_q == ENGINE_COMPARE) begin
      chosen_way_q     <= choice_way;
      chosen_old_way_q <= choice_old_way;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chosen_move_q <= 1'b0;
    end else if (engine_q == ENGINE_COMPARE) begin
      chosen_move_q <= choice_move;
    end
  end

  // Last written line, for the bank of its continuation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else if (flush_valid) begin
      last_valid_q <= 1'b0;
    end else if (write_valid || head_skip) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid || head_skip) begin
      last_end_pc_q <= head_end_pc;
      last_bank_q   <= way[0];
    end
  end

  // Write data with its codes
  always_comb begin
    head_entry.straddle = head.end_halfword > WINDOW_END;
    head_entry.count = head.count;
    head_entry.end_halfword = head.end_halfword;
    head_entry.high = head.window[WINDOW_WIDTH-1:SET_WIDTH];
    head_entry.offset = head.offset;
  end

  assign write_tag_word = tag_encode(head_entry);
  assign write_straddle = head_entry.straddle;

  assign write_set = head_set;
  assign write_way = way;
  assign write_line_word = line_encode(head.slots);

endmodule
