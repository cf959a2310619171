// Micro-op cache offline unit testbench

module tb;
  import kh_pkg::*;
  import kh_safety_pkg::*;
  import kh_uop_cache_pkg::*;

  localparam int unsigned SLICE_RUNS = 24;
  localparam int unsigned BETWEEN_CYCLES = 300;
  localparam int unsigned WINDOWS = 48;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned READY_LIMIT = 200;
  localparam logic [PC_WIDTH-1:0] CODE_BASE = PC_WIDTH'(40'h00_8000_0000);
  localparam int unsigned WAYS = UOP_CACHE_WAYS;
  localparam int unsigned SETS = UOP_CACHE_SETS;
  localparam int unsigned TAG_ROW_BITS = WAYS * TAG_WORD_WIDTH;

  logic                                         clk;
  logic                                         rst_n;
  squash_t                                      squash;
  logic                                         flush;

  array_maint_t      [    UOP_CACHE_ARRAYS-1:0] maint;
  array_report_t     [    UOP_CACHE_ARRAYS-1:0] report;

  logic                                         lookup_valid;
  uop_cache_lookup_t                            lookup;
  logic                                         lookup_ready;
  logic                                         result_valid;
  uop_cache_result_t                            result;
  logic                                         result_ready;
  logic                                         result_accept;
  logic              [UOP_CACHE_PATH_WIDTH-1:0] deliver_valid;
  decode_uop_t       [UOP_CACHE_PATH_WIDTH-1:0] deliver_uop;
  logic                                         deliver_ready;
  logic              [        DECODE_WIDTH-1:0] fill_valid;
  decode_uop_t       [        DECODE_WIDTH-1:0] fill_uop;
  logic                                         evict_ready;

  kh_uop_cache u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .safety_ucache_maint       (maint),
      .ucache_safety_report      (report),
      .be_ucache_redirect_valid  (1'b0),
      .be_ucache_redirect_target ('0),
      .be_ucache_target_fault    (TARGET_FAULT_NONE),
      .ftq_squash                (squash),
      .be_ucache_cache_flush     (1'b0),
      .safety_ucache_flush_valid (flush),
      .regs_ucache_enable        (1'b1),
      .safety_ucache_safe_state  (1'b0),
      .fetch_ucache_lookup_valid (lookup_valid),
      .fetch_ucache_lookup       (lookup),
      .ucache_fetch_lookup_ready (lookup_ready),
      .ucache_fetch_result_valid (result_valid),
      .ucache_fetch_result       (result),
      .fetch_ucache_result_ready (result_ready),
      .fetch_ucache_result_accept(result_accept),
      .ftq_ucache_early_valid    (1'b0),
      .ucache_fetch_early_ready  (),
      .fetch_ucache_early_take   (1'b0),
      .fetch_ucache_early_drop   (1'b0),
      .fetch_ucache_early_block  ('0),
      .ucache_deliver_valid      (deliver_valid),
      .ucache_deliver_uop        (deliver_uop),
      .deliver_ucache_ready      (deliver_ready),
      .decode_ucache_valid       (fill_valid),
      .decode_ucache_fill_uop    (fill_uop),
      .deliver_ucache_fill_ready (1'b1),
      .l1i_ucache_evict_valid    (1'b0),
      .ucache_l1i_evict_ready    (evict_ready),
      .l1i_ucache_evict_paddr    ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned errors;
  int unsigned cycle;

  task automatic fail(string what);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endtask

  // Program: every instruction is 4 bytes, with an encoding that no BIST background gives
  function automatic logic [INST_WIDTH-1:0] inst_at(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [31:0] hash;
    hash = pc[31:0] * 32'h9E37_79B1;
    hash = hash ^ (hash >> 15);
    if (hash[31:2] == '1) hash[2] = 1'b0;
    return {hash[31:2], 2'b11};
  endfunction

  function automatic logic [PC_WIDTH-1:0] window_pc(int unsigned window);
    /*verilator no_inline_task*/
    return CODE_BASE + PC_WIDTH'(window * 32);
  endfunction

  // Model of the lines, from the row layout of the safety document
  typedef struct {
    logic                valid;
    logic                dirty;
    logic [PC_WIDTH-1:0] entry_pc;
  } model_line_t;

  model_line_t model_line[SETS][WAYS];

  function automatic logic tag_row_covers(int unsigned bank, int unsigned set);
    /*verilator no_inline_task*/
    return set % 2 == bank;
  endfunction

  function automatic logic data_slice_covers(int unsigned bank, int unsigned slice,
                                             int unsigned set, int unsigned way);
    /*verilator no_inline_task*/
    int unsigned row;
    row = 4 * set + way / 2;
    return way % 2 == bank && row / 64 == slice;
  endfunction

  // Lines with a flipped bit: bit 0 in the tag, bit 1 in the line
  logic      [1:0]                                        corrupt         [SETS][WAYS];

  // Array writes seen at the RAM ports
  logic      [1:0][          WAYS-1:0]                    tag_write_seen;
  logic      [1:0]                                        data_write_seen;
  tag_word_t [1:0][          WAYS-1:0]                    tag_write_word;
  logic      [1:0][          WAYS-1:0][TAG_ROW_WIDTH-1:0] tag_write_row;
  logic      [1:0][DATA_ROW_WIDTH-1:0]                    data_write_row;

  for (genvar bank = 0; bank < 2; bank++) begin : g_monitor_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_monitor_way
      assign tag_write_seen[bank][way] = u_dut.g_tag_bank[bank].g_tag_way[way].u_tag_ram.enable &&
          u_dut.g_tag_bank[bank].g_tag_way[way].u_tag_ram.write_enable;
      assign tag_write_word[bank][way] = u_dut.g_tag_bank[bank].g_tag_way[way].u_tag_ram.write_data;
      assign tag_write_row[bank][way] = u_dut.g_tag_bank[bank].g_tag_way[way].u_tag_ram.address;
    end
    assign data_write_seen[bank] = u_dut.g_data_bank[bank].u_data_ram.enable &&
        u_dut.g_data_bank[bank].u_data_ram.write_enable;
    assign data_write_row[bank] = u_dut.g_data_bank[bank].u_data_ram.address;
  end

  // Backdoor flips by bank and way
  event flip_event;
  int unsigned flip_array;
  int unsigned flip_bank;
  int unsigned flip_way;
  int unsigned flip_row;
  int unsigned flip_column;

  for (genvar bank = 0; bank < 2; bank++) begin : g_flip_bank
    for (genvar way = 0; way < WAYS; way++) begin : g_flip_way
      always @(flip_event) begin
        if (flip_array == 0 && flip_bank == bank && flip_way == way) begin
          u_dut.g_tag_bank[bank].g_tag_way[way].u_tag_ram.flip_bit(flip_row, flip_column);
        end
      end
    end
    always @(flip_event) begin
      if (flip_array == 1 && flip_bank == bank) begin
        u_dut.g_data_bank[bank].u_data_ram.flip_bit(flip_row, flip_column);
      end
    end
  end

  // Lookups in flight, oldest first
  typedef struct {
    logic [PC_WIDTH-1:0] pc;
    logic                offline;
    int                  way;
  } flight_t;

  flight_t flight[$];
  int unsigned read_lookups;

  // Maintenance responses due, by cycle
  typedef struct {
    int unsigned                 array;
    int unsigned                 cycle;
    logic [MAINT_ROW_WIDTH-1:0]  row;
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic                        mismatch;
    logic [MAINT_GROUPS-1:0]     groups;
    logic [MAINT_BIT_WIDTH-1:0]  bit_index;
  } due_t;

  due_t                                due               [$];

  // Slice state driven by the sequence below
  logic                                offline;
  logic                                offline_q;
  int unsigned                         slice_array;
  int unsigned                         slice_bank;
  int unsigned                         slice_number;
  logic                                maint_valid;
  maint_request_t                      maint_request;
  int unsigned                         flipped_row;
  int unsigned                         flipped_column;
  logic                                flipped;

  // Counts that show each case was reached
  int unsigned                         hits_seen;
  int unsigned                         hits_after_slice;
  int unsigned                         offline_lookups;
  int unsigned                         offline_fill_uops;
  int unsigned                         lines_cleared;
  int unsigned                         mismatches_seen   [2];
  int unsigned                         reads_seen        [2];
  int unsigned                         refused_seen;
  int unsigned                         squashes_seen;
  int unsigned                         flushes_seen;
  int unsigned                         slices_done;
  logic           [SETS-1:0][WAYS-1:0] valid_before;

  // Fill traffic: one window in two cycles of four uops
  int unsigned                         fill_window;
  int unsigned                         fill_half;
  logic                                fill_busy;

  task automatic drive_fill();
    /*verilator no_inline_task*/
    fill_valid = '0;
    fill_uop   = '0;
    if (!fill_busy && $urandom_range(9) == 0) begin
      fill_busy   = 1'b1;
      fill_half   = 0;
      fill_window = $urandom_range(WINDOWS - 1);
    end
    if (fill_busy) begin
      for (int unsigned lane = 0; lane < DECODE_WIDTH; lane++) begin
        logic [PC_WIDTH-1:0] pc;
        pc = window_pc(fill_window) + PC_WIDTH'(16 * fill_half + 4 * lane);
        fill_valid[lane] = 1'b1;
        fill_uop[lane].next_pc = pc + 4;
        fill_uop[lane].uop.pc = pc;
        fill_uop[lane].uop.inst = inst_at(pc);
        fill_uop[lane].uop.op = OP_ALU;
        fill_uop[lane].uop.cfi = CFI_NONE;
        fill_uop[lane].segment_last = lane == DECODE_WIDTH - 1;
      end
      if (offline) offline_fill_uops += DECODE_WIDTH;
      fill_half++;
      if (fill_half == 2) fill_busy = 1'b0;
    end
  endtask

  // Router traffic: lookups at a window base or at its second line, blocks to the window end
  logic [FTQ_INDEX_WIDTH-1:0] ftq_index;

  task automatic drive_lookup();
    /*verilator no_inline_task*/
    if (!lookup_valid && $urandom_range(2) != 0) begin
      logic [PC_WIDTH-1:0] base;
      base = window_pc($urandom_range(WINDOWS - 1));
      lookup_valid = 1'b1;
      lookup = '0;
      lookup.pc = base + ($urandom_range(3) == 0 ? PC_WIDTH'(24) : '0);
      lookup.ftq_index = ftq_index;
      lookup.block.start_pc = lookup.pc;
      lookup.block.end_pc = base + 32;
      lookup.block.end_kind = END_WINDOW;
      lookup.block.end_cfi = CFI_NONE;
      lookup.block.next_pc = base + 32;
      lookup.block.target_fault = TARGET_FAULT_NONE;
      ftq_index++;
    end
    result_ready  = $urandom_range(4) != 0;
    result_accept = $urandom_range(3) != 0;
    deliver_ready = $urandom_range(4) != 0;
  endtask

  // A hit needs a line that the model holds valid and clean when the lookup reads the tags. The
  // line can go offline before the result is taken, but maintenance writes it only after that.
  function automatic int line_clean(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    for (int unsigned way = 0; way < WAYS; way++) begin
      model_line_t line;
      line = model_line[pc[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH]][way];
      if (line.valid && !line.dirty && line.entry_pc == pc) return way;
    end
    return -1;
  endfunction

  // Check a result against the model: no hit while offline, and a hit only on a line filled since
  // its rows were last written by maintenance
  task automatic check_result();
    /*verilator no_inline_task*/
    flight_t taken;
    if (flight.size() == 0) begin
      fail("result without a lookup");
      return;
    end
    taken = flight.pop_front();
    if (!taken.offline) read_lookups--;
    if (result.lookup_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] != taken.pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH]) begin
      fail($sformatf("result for %h, expected the window of %h", result.lookup_pc, taken.pc));
    end
    if (!result.hit) return;
    hits_seen++;
    if (slices_done != 0) hits_after_slice++;
    if (taken.offline) fail($sformatf("hit at %h for a lookup taken while offline", taken.pc));
    if (taken.way < 0 ||
        model_line[taken.pc[WINDOW_OFFSET_WIDTH+:UOP_CACHE_SET_WIDTH]][taken.way].dirty) begin
      fail($sformatf("hit at %h on no line the model holds clean and valid", result.lookup_pc));
    end
  endtask

  task automatic check_delivery();
    /*verilator no_inline_task*/
    for (int unsigned lane = 0; lane < UOP_CACHE_PATH_WIDTH; lane++) begin
      if (deliver_valid[lane] && (deliver_uop[lane].uop.inst !== inst_at(
              deliver_uop[lane].uop.pc
          ) || deliver_uop[lane].uop.op !== OP_ALU)) begin
        fail($sformatf(
             "lane %0d delivers %h at %h, expected %h",
             lane,
             deliver_uop[lane].uop.inst,
             deliver_uop[lane].uop.pc,
             inst_at(
                 deliver_uop[lane].uop.pc
             )
             ));
      end
    end
  endtask

  // Take the array writes of this cycle into the model
  task automatic observe_writes(logic maint_write_taken);
    /*verilator no_inline_task*/
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        if (tag_write_seen[bank][way]) begin
          int unsigned set;
          tag_entry_t  entry;
          set = 2 * tag_write_row[bank][way] + bank;
          if (offline && !maint_write_taken) fail("a fill wrote a tag while offline");
          if (maint_write_taken) begin
            model_line[set][way].dirty = 1'b1;
          end else begin
            entry = tag_entry_t'(tag_write_word[bank][way][TAG_DATA_WIDTH-1:0]);
            model_line[set][way].valid = 1'b1;
            model_line[set][way].dirty = 1'b0;
            corrupt[set][way] = '0;
            model_line[set][way].entry_pc = {entry.high, 5'(set), entry.offset, 1'b0};
          end
        end
      end
      if (data_write_seen[bank]) begin
        int unsigned row;
        row = data_write_row[bank];
        if (offline && !maint_write_taken) fail("a fill wrote a line while offline");
        if (maint_write_taken) model_line[row/4][2*(row%4)+bank].dirty = 1'b1;
      end
    end
  endtask

  // Expected compare of a read: rows hold the last background, with the one flipped bit
  function automatic due_t expect_read(int unsigned array, maint_request_t request);
    /*verilator no_inline_task*/
    due_t expected;
    expected.array = array;
    expected.cycle = cycle + 2;
    expected.row = request.row;
    expected.bank = request.bank;
    expected.mismatch = flipped && flipped_row == request.row;
    expected.groups = '0;
    expected.bit_index = '0;
    if (expected.mismatch) begin
      expected.bit_index = MAINT_BIT_WIDTH'(flipped_column);
      expected.groups = array == 0 ? MAINT_GROUPS'(1) << (flipped_column / TAG_WORD_WIDTH) : 1;
    end
    return expected;
  endfunction

  int unsigned tag_errors_seen;
  int unsigned line_errors_seen;

  // Flip one bit of a valid line's tag or data between slices
  task automatic corrupt_line();
    /*verilator no_inline_task*/
    int unsigned set;
    int unsigned way;
    set = $urandom_range(SETS - 1);
    way = $urandom_range(WAYS - 1);
    if (!(u_dut.line_valid_a_q[set*WAYS+way] && u_dut.line_valid_b_q[set*WAYS+way])) return;
    if ($urandom_range(1) == 0) begin
      flip_array = 0;
      flip_bank = set % 2;
      flip_way = way;
      flip_row = set / 2;
      flip_column = $urandom_range(TAG_WORD_WIDTH - 1);
      corrupt[set][way][0] = 1'b1;
    end else begin
      flip_array = 1;
      flip_bank = way % 2;
      flip_way = 0;
      flip_row = 4 * set + way / 2;
      flip_column = $urandom_range(LINE_WORD_WIDTH - 1);
      corrupt[set][way][1] = 1'b1;
    end
    ->flip_event;
  endtask

  // Every reported line must be one the testbench corrupted, on the port of its kind
  task automatic check_error_reports();
    /*verilator no_inline_task*/
    for (int unsigned array = 0; array < UOP_CACHE_ARRAYS; array++) begin
      array_error_t error;
      error = report[array].error;
      if (error.valid !== (error.detected != '0) || error.corrected !== '0 ||
          error.detected[ERROR_UNITS-1:2*WAYS] !== '0) begin
        fail($sformatf("array %0d malformed error report %h", array, error));
        continue;
      end
      for (int unsigned unit = 0; unit < 2 * WAYS; unit++) begin
        if (error.detected[unit]) begin
          int unsigned set;
          int unsigned way;
          set = (error.index + unit / WAYS) % SETS;
          way = unit % WAYS;
          if (array == 0 && !corrupt[set][way][0]) begin
            fail($sformatf(
                 "tag error reported for set %0d way %0d, which has no flipped tag bit", set, way));
          end
          if (array == 1 && (!corrupt[set][way][1] || corrupt[set][way][0])) begin
            fail($sformatf(
                 "line error reported for set %0d way %0d, expected %s",
                 set,
                 way,
                 corrupt[set][way][0] ? "a tag error" : "none"
                 ));
          end
          if (array == 0) tag_errors_seen++;
          if (array == 1) line_errors_seen++;
          corrupt[set][way] = '0;
          model_line[set][way].valid = 1'b0;
        end
      end
    end
  endtask

  // One clock: drive at the falling edge, check the outputs of this cycle, clock, update the model
  task automatic step();
    /*verilator no_inline_task*/
    logic lookup_taken;
    logic result_taken;
    logic maint_taken;
    logic maint_write_taken;
    logic [UOP_CACHE_ARRAYS-1:0] offline_ready_expected;

    @(negedge clk);
    cycle++;
    drive_lookup();
    drive_fill();
    squash = '0;
    squash.valid = $urandom_range(199) == 0;
    flush = !offline && $urandom_range(499) == 0;
    maint = '0;
    for (int unsigned array = 0; array < UOP_CACHE_ARRAYS; array++) begin
      maint[array].offline.valid = offline && slice_array == array;
      maint[array].offline.bank  = MAINT_BANK_WIDTH'(slice_bank);
      maint[array].offline.slice = MAINT_SLICE_WIDTH'(slice_number);
    end
    maint[slice_array].request_valid = maint_valid;
    maint[slice_array].request = maint_request;
    #1;

    // Ready levels: offline_ready once no lookup that read is left, at most a cycle after the rise
    for (int unsigned array = 0; array < UOP_CACHE_ARRAYS; array++) begin
      if (report[array].offline_ready && (!maint[array].offline.valid || read_lookups != 0)) begin
        fail($sformatf(
             "array %0d offline_ready with %0d reading lookups in flight", array, read_lookups));
      end
      if (maint[array].offline.valid && offline_q && read_lookups == 0 &&
          !report[array].offline_ready) begin
        fail($sformatf("array %0d offline_ready low with no reading lookup in flight", array));
      end
      if (!maint[array].offline.valid && report[array].request_ready) begin
        fail($sformatf("array %0d ready for a request while online", array));
      end
    end
    if (maint_valid && report[slice_array].offline_ready &&
        (maint_request.op == MAINT_READ || maint_request.op == MAINT_WRITE) !=
        report[slice_array].request_ready) begin
      fail($sformatf(
           "request_ready %b for operation %0d", report[slice_array].request_ready, maint_request.op
           ));
    end

    lookup_taken = lookup_valid && lookup_ready && !squash.valid;
    result_taken = result_valid && result_ready && !squash.valid;
    maint_taken = maint_valid && report[slice_array].request_ready;
    maint_write_taken = maint_taken && maint_request.op == MAINT_WRITE;
    if (result_taken) check_result();
    check_delivery();
    check_error_reports();
    if (lookup_taken) begin
      flight.push_back('{pc: lookup.pc, offline: offline, way: line_clean(lookup.pc)});
      if (!offline) read_lookups++;
      if (offline) offline_lookups++;
    end
    if (maint_taken && maint_request.op == MAINT_READ) begin
      due.push_back(expect_read(slice_array, maint_request));
    end

    // Responses due now
    for (int unsigned array = 0; array < UOP_CACHE_ARRAYS; array++) begin
      logic expected_valid;
      due_t expected;
      expected_valid = due.size() != 0 && due[0].cycle == cycle && due[0].array == array;
      if (expected_valid) expected = due.pop_front();
      if (report[array].response_valid !== expected_valid) begin
        fail($sformatf(
             "array %0d response_valid %b, expected %b",
             array,
             report[array].response_valid,
             expected_valid
             ));
      end else if (expected_valid) begin
        reads_seen[array]++;
        if (expected.mismatch) mismatches_seen[array]++;
        if (report[array].response.op !== MAINT_READ || report[array].response.row !== expected.row ||
            report[array].response.bank !== expected.bank ||
            report[array].response.mismatch !== expected.mismatch ||
            report[array].response.mismatch_groups !== expected.groups ||
            report[array].response.mismatch_bit !== expected.bit_index) begin
          fail($sformatf(
               "array %0d row %0d response mismatch %b groups %h bit %0d, expected %b %h %0d",
               array,
               expected.row,
               report[array].response.mismatch,
               report[array].response.mismatch_groups,
               report[array].response.mismatch_bit,
               expected.mismatch,
               expected.groups,
               expected.bit_index
               ));
        end
      end
    end

    // Clock edge, then the model
    observe_writes(maint_write_taken);
    @(posedge clk);
    #1;
    if (lookup_taken) lookup_valid = 1'b0;

    // A squash empties the pipeline and the router drops its lookup; a flush clears every line
    if (squash.valid) begin
      flight.delete();
      read_lookups = 0;
      lookup_valid = 1'b0;
      squashes_seen++;
    end
    if (flush) begin
      for (int unsigned set = 0; set < SETS; set++) begin
        for (int unsigned way = 0; way < WAYS; way++) model_line[set][way].valid = 1'b0;
      end
      flushes_seen++;
    end
    if (maint_taken) maint_valid = 1'b0;
    offline_q = offline;
    if (cycle > CYCLE_LIMIT) begin
      $display("cycle watchdog at %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // Offer one request and wait until it is taken
  task automatic offer(maint_op_e op, int unsigned row, logic background);
    /*verilator no_inline_task*/
    maint_request = '0;
    maint_request.op = op;
    maint_request.bank = MAINT_BANK_WIDTH'(slice_bank);
    maint_request.row = MAINT_ROW_WIDTH'(row);
    maint_request.background = background;
    maint_valid = 1'b1;
    while (maint_valid) step();
  endtask

  // A request the cache must refuse: offered for a few cycles, then withdrawn
  task automatic offer_refused(maint_op_e op);
    /*verilator no_inline_task*/
    maint_request = '0;
    maint_request.op = op;
    maint_request.bank = MAINT_BANK_WIDTH'(slice_bank);
    maint_valid = 1'b1;
    repeat (3) begin
      step();
      if (!maint_valid) fail($sformatf("operation %0d was taken", op));
      maint_valid = 1'b1;
    end
    maint_valid = 1'b0;
    refused_seen++;
  endtask

  // One run over a slice: write, flip one bit, read, write the other background, read, write zero
  task automatic run_slice();
    /*verilator no_inline_task*/
    int unsigned rows;
    int unsigned first_row;
    int unsigned waited;
    int unsigned width;

    slice_array = $urandom_range(1);
    slice_bank = $urandom_range(1);
    slice_number = slice_array == 1 ? $urandom_range(1) : 0;
    rows = slice_array == 0 ? TAG_ROWS : 64;
    first_row = slice_array == 0 ? 0 : 64 * slice_number;
    width = slice_array == 0 ? TAG_ROW_BITS : LINE_WORD_WIDTH;
    $display("cycle %0d: slice of array %0d, bank %0d, slice %0d", cycle, slice_array, slice_bank,
             slice_number);

    // Lines whose tag or data lies in the slice are cleared as the slice goes offline
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        valid_before[set][way] = u_dut.line_valid_a_q[set*WAYS+way] ||
            u_dut.line_valid_b_q[set*WAYS+way];
      end
    end
    offline = 1'b1;
    step();
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        logic covered;
        logic now_valid;
        covered = slice_array == 0 ? tag_row_covers(slice_bank, set) :
            data_slice_covers(slice_bank, slice_number, set, way);
        now_valid = u_dut.line_valid_a_q[set*WAYS+way] || u_dut.line_valid_b_q[set*WAYS+way];
        if (covered) begin
          if (valid_before[set][way]) lines_cleared++;
          if (now_valid)
            fail($sformatf("set %0d way %0d still valid after going offline", set, way));
          model_line[set][way].valid = 1'b0;
        end else if (now_valid != valid_before[set][way]) begin
          fail($sformatf("set %0d way %0d outside the slice changed as it went offline", set, way));
        end
      end
    end

    // Wait for the rows
    waited = 0;
    while (!report[slice_array].offline_ready) begin
      step();
      waited++;
      if (waited > READY_LIMIT) begin
        fail("offline_ready never rose");
        break;
      end
    end

    offer_refused(MAINT_INVALIDATE);
    offer_refused(MAINT_SCRUB);
    flipped = 1'b0;
    for (int unsigned row = 0; row < rows; row++) offer(MAINT_WRITE, first_row + row, 1'b0);
    flip_array = slice_array;
    flip_bank = slice_bank;
    flipped_row = first_row + $urandom_range(rows - 1);
    flipped_column = $urandom_range(width - 1);
    flip_row = flipped_row;
    flip_way = slice_array == 0 ? flipped_column / TAG_WORD_WIDTH : 0;
    flip_column = slice_array == 0 ? flipped_column % TAG_WORD_WIDTH : flipped_column;
    ->flip_event;
    flipped = 1'b1;
    for (int unsigned row = 0; row < rows; row++) offer(MAINT_READ, first_row + row, 1'b0);
    repeat (3) step();
    flipped = 1'b0;
    for (int unsigned row = 0; row < rows; row++) offer(MAINT_WRITE, first_row + row, 1'b1);
    for (int unsigned row = rows; row > 0; row--) offer(MAINT_READ, first_row + row - 1, 1'b1);
    for (int unsigned row = 0; row < rows; row++) offer(MAINT_WRITE, first_row + row, 1'b0);
    for (int unsigned row = 0; row < rows; row++) offer(MAINT_READ, first_row + row, 1'b0);
    repeat (3) step();
    offline = 1'b0;
    slices_done++;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    hits_seen = 0;
    hits_after_slice = 0;
    offline_lookups = 0;
    offline_fill_uops = 0;
    lines_cleared = 0;
    mismatches_seen = '{0, 0};
    reads_seen = '{0, 0};
    refused_seen = 0;
    squashes_seen = 0;
    flushes_seen = 0;
    squash = '0;
    flush = 1'b0;
    slices_done = 0;
    read_lookups = 0;
    offline = 1'b0;
    offline_q = 1'b0;
    slice_array = 0;
    slice_bank = 0;
    slice_number = 0;
    maint_valid = 1'b0;
    maint_request = '0;
    flipped = 1'b0;
    fill_busy = 1'b0;
    ftq_index = '0;
    maint = '0;
    lookup_valid = 1'b0;
    lookup = '0;
    result_ready = 1'b0;
    result_accept = 1'b0;
    deliver_ready = 1'b0;
    fill_valid = '0;
    fill_uop = '0;
    tag_errors_seen = 0;
    line_errors_seen = 0;
    for (int unsigned set = 0; set < SETS; set++) begin
      for (int unsigned way = 0; way < WAYS; way++) begin
        model_line[set][way] = '{1'b0, 1'b0, '0};
        corrupt[set][way] = '0;
      end
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned run = 0; run < SLICE_RUNS; run++) begin
      for (int unsigned count = 0; count < BETWEEN_CYCLES; count++) begin
        if (count % 20 == 10) corrupt_line();
        step();
      end
      run_slice();
      $display("cycle %0d: %0d slices done, %0d hits, %0d errors", cycle, slices_done, hits_seen,
               errors);
    end
    repeat (BETWEEN_CYCLES) step();

    $display("hits %0d (%0d after the first slice), lookups while offline %0d", hits_seen,
             hits_after_slice, offline_lookups);
    $display("fill uops while offline %0d, valid lines cleared at slice starts %0d",
             offline_fill_uops, lines_cleared);
    $display("reads %0d and %0d, mismatches %0d and %0d, refused requests %0d", reads_seen[0],
             reads_seen[1], mismatches_seen[0], mismatches_seen[1], refused_seen);
    $display("tag errors reported %0d, line errors reported %0d, squashes %0d, flushes %0d",
             tag_errors_seen, line_errors_seen, squashes_seen, flushes_seen);
    if (hits_after_slice == 0 || offline_lookups == 0 || offline_fill_uops == 0 ||
        lines_cleared == 0 || mismatches_seen[0] == 0 || mismatches_seen[1] == 0 ||
        tag_errors_seen == 0 || line_errors_seen == 0 || squashes_seen == 0 ||
        flushes_seen == 0) begin
      fail("a case was never exercised");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
