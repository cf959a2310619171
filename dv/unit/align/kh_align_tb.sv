// Aligner unit testbench

module tb;
  import kh_pkg::*;

  localparam int unsigned HALFWORD_BITS = 16;
  localparam int unsigned CYCLE_LIMIT = 20000;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam logic [HALFWORD_BITS-1:0] SHORT_HALFWORD = 16'h0001;
  localparam logic [HALFWORD_BITS-1:0] LONG_LOW_HALFWORD = 16'h0013;
  localparam logic [HALFWORD_BITS-1:0] LONG_HIGH_HALFWORD = 16'h0000;

  // Lane fields the reference predicts
  typedef struct packed {
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic                       compressed;
    logic                       segment_last;
    logic                       segment_end_only;
    logic                       incomplete;
    logic                       last_in_block;
  } lane_t;

  // First half held by the reference
  typedef struct packed {
    logic                       valid;
    logic [PC_WIDTH-1:0]        pc;
    logic [FTQ_INDEX_WIDTH-1:0] ftq_index;
    logic                       block_last;
  } held_t;

  logic clk;
  logic rst_n;
  squash_t ftq_squash;
  logic fetch_align_valid;
  fetch_window_t fetch_align_window;
  logic align_fetch_ready;
  logic [DECODE_WIDTH-1:0] align_decode_valid;
  align_inst_t [DECODE_WIDTH-1:0] align_decode_inst;
  logic decode_align_ready;

  fetch_window_t windows[$];
  lane_t expected[$];
  held_t held;
  int unsigned cycle;
  int unsigned errors;
  int unsigned lanes_seen;

  kh_align u_align (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .be_align_redirect_valid (1'b0),
      .be_align_redirect_target('0),
      .ftq_squash              (ftq_squash),
      .fetch_align_valid       (fetch_align_valid),
      .fetch_align_window      (fetch_align_window),
      .align_fetch_ready       (align_fetch_ready),
      .align_decode_valid      (align_decode_valid),
      .align_decode_inst       (align_decode_inst),
      .decode_align_ready      (decode_align_ready)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report a mismatch, up to a limit
  function automatic void report(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR: %s", message);
  endfunction

  // Window from a list of instruction lengths in halfwords, placed from a halfword on
  // Halfwords outside the list hold 16-bit instructions.
  function automatic fetch_window_t make_window(
      logic [PC_WIDTH-1:0] base_pc, int unsigned ftq_index, int unsigned start_halfword,
      int unsigned end_halfword, bit block_last, bit continues, int unsigned lengths[$],
      int unsigned first_halfword = 0, bit follows = 1'b0);
    fetch_window_t window;
    int unsigned   h;
    window = '0;
    window.base_pc = base_pc;
    window.ftq_index = FTQ_INDEX_WIDTH'(ftq_index);
    window.start_halfword = HALFWORD_INDEX_WIDTH'(start_halfword);
    window.end_halfword = HALFWORD_COUNT_WIDTH'(end_halfword);
    window.block_last = block_last;
    window.continues = continues;
    window.end_kind = block_last ? END_TAKEN : END_WINDOW;
    window.end_cfi = block_last ? CFI_JUMP : CFI_NONE;
    window.next_pc = follows || !block_last ? base_pc + PC_WIDTH'(2 * WINDOW_HALFWORDS) :
        PC_WIDTH'(40'h9000);
    for (int unsigned i = 0; i < WINDOW_HALFWORDS; i++) begin
      window.data[i*HALFWORD_BITS+:HALFWORD_BITS] = SHORT_HALFWORD;
    end
    h = first_halfword;
    foreach (lengths[i]) begin
      if (h >= WINDOW_HALFWORDS) break;
      if (lengths[i] == 2) begin
        window.data[h*HALFWORD_BITS+:HALFWORD_BITS] = LONG_LOW_HALFWORD;
        if (h + 1 < WINDOW_HALFWORDS) begin
          window.data[(h+1)*HALFWORD_BITS+:HALFWORD_BITS] = LONG_HIGH_HALFWORD;
        end
      end
      h += lengths[i];
    end
    return window;
  endfunction

  // Reference: the lanes a window gives, from the segment rules of the aligner
  function automatic void expect_window(fetch_window_t window);
    int unsigned h;
    int unsigned starts[$];
    bit joined_close;
    bit long_at[WINDOW_HALFWORDS];
    lane_t lane;

    for (int unsigned i = 0; i < WINDOW_HALFWORDS; i++) begin
      long_at[i] = window.data[i*HALFWORD_BITS+:2] == 2'b11;
    end

    h = window.start_halfword;
    joined_close = 1'b0;

    // Join or drop a held half
    if (held.valid) begin
      lane = '0;
      lane.pc = held.pc;
      lane.ftq_index = held.ftq_index;
      if (window.continues) begin
        h++;
        lane.compressed = 1'b0;
      end else begin
        // The half is given up as an incomplete lane, last of its block
        lane.incomplete = 1'b1;
        lane.last_in_block = held.block_last;
        lane.segment_last = held.block_last;
      end
      held.valid = 1'b0;
      expected.push_back(lane);
      if (window.continues) begin
        // Patched below once the window's own starts are known
        joined_close = 1'b1;
      end
    end

    // Walk the starts of the segment
    while (h < window.end_halfword) begin
      starts.push_back(h);
      h += long_at[h] ? 2 : 1;
    end

    // Close the joined instruction of this block when nothing follows it
    if (joined_close) begin
      lane = expected.pop_back();
      lane.last_in_block = held.block_last || (window.block_last && starts.size() == 0);
      lane.segment_last = lane.last_in_block;
      expected.push_back(lane);
    end

    foreach (starts[i]) begin
      bit last;
      last = window.block_last && i == starts.size() - 1;
      if (starts[i] == WINDOW_HALFWORDS - 1 && long_at[starts[i]] && window.block_last &&
          window.next_pc != window.base_pc + PC_WIDTH'(2 * WINDOW_HALFWORDS)) begin
        // No continuing window follows, so the straddler goes out incomplete at once
        lane = '0;
        lane.pc = window.base_pc + PC_WIDTH'(2 * starts[i]);
        lane.ftq_index = window.ftq_index;
        lane.incomplete = 1'b1;
        lane.last_in_block = last;
        lane.segment_last = last;
        expected.push_back(lane);
      end else if (starts[i] == WINDOW_HALFWORDS - 1 && long_at[starts[i]]) begin
        held.valid = 1'b1;
        held.pc = window.base_pc + PC_WIDTH'(2 * starts[i]);
        held.ftq_index = window.ftq_index;
        held.block_last = last;
      end else begin
        lane = '0;
        lane.pc = window.base_pc + PC_WIDTH'(2 * starts[i]);
        lane.ftq_index = window.ftq_index;
        lane.compressed = !long_at[starts[i]];
        lane.last_in_block = last;
        lane.segment_last = last;
        expected.push_back(lane);
      end
    end

    // A block-last window with nothing of its own closes with an end-only lane
    if (window.block_last && starts.size() == 0 && !(joined_close && !held.block_last)) begin
      lane = '0;
      lane.pc = window.base_pc + PC_WIDTH'(2 * window.start_halfword);
      lane.ftq_index = window.ftq_index;
      lane.segment_end_only = 1'b1;
      lane.segment_last = 1'b1;
      expected.push_back(lane);
    end
  endfunction

  // Queue a window and its expected lanes
  function automatic void add(fetch_window_t window);
    expect_window(window);
    windows.push_back(window);
  endfunction

  // Windows of the test, in fetch order
  // Each group names the shape it covers. FTQ indices not shown went to the micro-op
  // cache and never reach the aligner.
  task automatic build_windows();
    held = '0;

    // Remainder at halfword 1 after a straddling cache line, then the same index after a wrap
    $display("case: remainder at halfword 1, index 7 twice with only cache blocks between");
    add(make_window(40'h80001040, 7, 1, 5, 1, 0, '{1, 1, 2}, 1));
    add(make_window(40'h80001040, 7, 1, 5, 1, 0, '{1, 1, 2}, 1));
    add(make_window(40'h80001040, 9, 1, 5, 1, 0, '{1, 1, 2}, 1));
    add(make_window(40'h80001040, 9, 1, 5, 1, 0, '{1, 1, 2}, 1));

    // Remainder in the second window of a block, after a decode segment of the same index
    $display("case: remainder in the second window, index 15 twice");
    add(make_window(40'h10240, 15, 2, 10, 1, 0, '{2, 2, 1, 1, 2}, 2));
    add(make_window(40'h10240, 15, 0, 2, 1, 0, '{2}));

    // Remainder mid-window running into a second window with a joined straddler
    $display("case: remainder mid-window over two windows, straddler joined");
    add(make_window(40'h2000, 3, 4, 16, 0, 0, '{1, 2, 1, 2, 1, 1, 2, 1, 2}, 4));
    add(make_window(40'h2020, 3, 0, 3, 1, 1, '{2, 1}, 1));
    add(make_window(40'h2020, 3, 1, 3, 1, 0, '{2}, 1));

    // Block ending with a straddler, closed by the continuing block's first lane
    $display("case: straddling block end joined into the next block");
    add(make_window(40'h3000, 4, 8, 16, 1, 0, '{1, 1, 1, 2, 1, 1, 2}, 8, 1));
    add(make_window(40'h3020, 5, 0, 16, 1, 1, '{2, 1, 1, 2, 2, 2, 1, 1, 1, 1, 1}, 1));

    // Straddler dropped by a window that does not continue, then its index again
    $display("case: dropped straddler, then its index again");
    add(make_window(40'h4000, 9, 13, 16, 1, 0, '{1, 2}, 13, 1));
    add(make_window(40'h5000, 10, 6, 12, 1, 0, '{2, 2, 1, 1}, 6));
    add(make_window(40'h4000, 9, 13, 16, 1, 0, '{2, 1}, 13, 1));
    add(make_window(40'h4020, 9, 1, 4, 1, 0, '{1, 1, 1}, 1));

    // Straddler at a taken block end that no window will join
    $display("case: straddler past a taken end, then the same index");
    add(make_window(40'h5020, 11, 4, 16, 1, 0, '{2, 1, 1, 2, 1, 2, 1, 1, 2}, 4));
    add(make_window(40'h5020, 11, 4, 16, 1, 0, '{2, 1, 1, 2, 1, 2, 1, 1, 2}, 4));

    // Second window consumed by the joined straddler, end at halfword 1
    $display("case: second window holds only the joined half");
    add(make_window(40'h6000, 12, 10, 16, 0, 0, '{1, 1, 1, 1, 2}, 10));
    add(make_window(40'h6020, 12, 0, 1, 1, 1, '{1}, 1));
    add(make_window(40'h6020, 12, 1, 6, 1, 0, '{1, 2, 1, 1}, 1));

    // Block whose only instruction is a straddler past a taken end, as a jump at
    // halfword 15 that targets the straddler itself gives again and again
    $display("case: block of one straddler past a taken end, three times");
    add(make_window(40'h8800, 14, 15, 16, 1, 0, '{2}, 15));
    add(make_window(40'h8800, 15, 15, 16, 1, 0, '{2}, 15));
    add(make_window(40'h8800, 0, 15, 16, 1, 0, '{2}, 15));

    // Window of more than four instructions after the same index
    $display("case: long remainder after its own index");
    add(make_window(40'h7000, 12, 0, 16, 1, 0, '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}));

    // Last window of the run: a straddler past a taken end with nothing after it
    $display("case: straddler past a taken end as the last window");
    add(make_window(40'h8000, 13, 13, 16, 1, 0, '{1, 1, 2}, 13));
  endtask

  // Present windows in order, popped when the aligner takes them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_align_valid <= 1'b0;
    end else begin
      if (fetch_align_valid && align_fetch_ready) begin
        void'(windows.pop_front());
      end
      if (windows.size() > 0 && !(fetch_align_valid && align_fetch_ready && windows.size() == 1)) begin
        fetch_align_valid <= 1'b1;
      end else begin
        fetch_align_valid <= 1'b0;
      end
    end
  end

  always_comb fetch_align_window = windows.size() > 0 ? windows[0] : '0;

  // Back-pressure from decode on a fixed pattern
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_align_ready <= 1'b0;
    end else begin
      decode_align_ready <= (cycle % 7) != 3 && (cycle % 11) != 5;
    end
  end

  // Compare every lane taken by decode with the reference
  always @(posedge clk) begin
    if (rst_n && decode_align_ready) begin
      for (int lane = 0; lane < DECODE_WIDTH; lane++) begin
        if (align_decode_valid[lane]) begin
          lane_t got;
          lane_t want;
          got = '{
              pc: align_decode_inst[lane].pc,
              ftq_index: align_decode_inst[lane].ftq_index,
              compressed:
              align_decode_inst[lane].segment_end_only
              ?
              1'b0
              :
              align_decode_inst[lane].compressed,
              segment_last: align_decode_inst[lane].segment_last,
              segment_end_only: align_decode_inst[lane].segment_end_only,
              incomplete: align_decode_inst[lane].incomplete,
              last_in_block: align_decode_inst[lane].last_in_block
          };
          lanes_seen++;
          if (expected.size() == 0) begin
            report($sformatf("lane at %h index %0d with nothing expected", got.pc, got.ftq_index));
          end else begin
            want = expected.pop_front();
            if (got != want) begin
              report($sformatf(
                     "lane %0d: pc %h index %0d c %0b last %0b end-only %0b incomplete %0b block-last %0b, expected pc %h index %0d c %0b last %0b end-only %0b incomplete %0b block-last %0b",
                     lanes_seen,
                     got.pc,
                     got.ftq_index,
                     got.compressed,
                     got.segment_last,
                     got.segment_end_only,
                     got.incomplete,
                     got.last_in_block,
                     want.pc,
                     want.ftq_index,
                     want.compressed,
                     want.segment_last,
                     want.segment_end_only,
                     want.incomplete,
                     want.last_in_block
                     ));
            end
          end
        end
      end
    end
  end

  always @(posedge clk) cycle++;

  initial begin
    int unsigned planned;
    ftq_squash = '0;
    cycle = 0;
    errors = 0;
    lanes_seen = 0;
    rst_n = 1'b0;
    build_windows();
    planned = expected.size();
    $display("test align: %0d windows, %0d lanes expected", windows.size(), planned);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Run until the windows are gone and the lanes are out
    while ((windows.size() > 0 || expected.size() > 0) && cycle < CYCLE_LIMIT) @(posedge clk);
    repeat (8) @(posedge clk);

    if (windows.size() > 0 || expected.size() > 0) begin
      report($sformatf(
             "stopped at cycle %0d with %0d windows and %0d lanes left",
             cycle,
             windows.size(),
             expected.size()
             ));
    end
    if (lanes_seen != planned) begin
      report($sformatf("%0d lanes seen, %0d expected", lanes_seen, planned));
    end
    $display("result: %0d lanes compared, %0d errors", lanes_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
