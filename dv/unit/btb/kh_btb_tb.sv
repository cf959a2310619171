// Main BTB unit testbench

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned POOL_WINDOWS = 24;
  localparam int unsigned CODE_WIDTH = 64;
  localparam int unsigned DATA_WIDTH = 57;
  localparam int unsigned CHECK_WIDTH = 6;
  localparam int unsigned ROWS = BTB_BANK_ROWS;

  typedef logic [CODE_WIDTH-1:0] code_t;
  typedef logic [DATA_WIDTH-1:0] data_t;
  typedef code_t [BTB_WAYS-1:0] row_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Device under test

  array_maint_t                      maint;
  array_report_t                     report;
  retire_mask_t                      retired;
  logic                              lookup_valid;
  logic          [     PC_WIDTH-1:0] lookup_pc;
  logic                              hold_p1;
  btb_way_t      [BTB_READ_WAYS-1:0] ways_p1;
  logic                              update_valid;
  btb_update_t                       update;
  logic                              update_ready;

  kh_btb dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_btb_maint       (maint),
      .btb_safety_report      (report),
      .safety_btb_retired_ways(retired),
      .bpu_btb_lookup_valid_p0(lookup_valid),
      .bpu_btb_lookup_pc_p0   (lookup_pc),
      .bpu_btb_hold_p1        (hold_p1),
      .btb_bpu_ways_p1        (ways_p1),
      .bpu_btb_update_valid   (update_valid),
      .bpu_btb_update         (update),
      .btb_bpu_update_ready   (update_ready)
  );

  // Independent SECDED (64,57): data bits at the columns that are not powers of two, a Hamming check
  // bit per column bit above the data, and the overall parity on top

  int unsigned data_column[DATA_WIDTH];

  function automatic void build_columns();
    /*verilator no_inline_task*/
    int unsigned column;
    column = 1;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      column++;
      while ((column & (column - 1)) == 0) column++;
      data_column[index] = column;
    end
  endfunction

  function automatic logic [CHECK_WIDTH-1:0] hamming(data_t data);
    /*verilator no_inline_task*/
    logic [CHECK_WIDTH-1:0] check;
    check = '0;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      if (data[index]) check ^= CHECK_WIDTH'(data_column[index]);
    end
    return check;
  endfunction

  function automatic code_t encode(data_t data);
    /*verilator no_inline_task*/
    logic [CHECK_WIDTH-1:0] check;
    check = hamming(data);
    return {^{check, data}, check, data};
  endfunction

  function automatic bit code_error(code_t code);
    /*verilator no_inline_task*/
    return code != encode(code[DATA_WIDTH-1:0]);
  endfunction

  function automatic bit code_odd(code_t code);
    /*verilator no_inline_task*/
    return ^code;
  endfunction

  // Scrub result of one way: a single flipped bit is corrected, an even error with a nonzero
  // syndrome is zeroed
  function automatic code_t repair(code_t code);
    /*verilator no_inline_task*/
    logic  [CHECK_WIDTH-1:0] syndrome;
    data_t                   data;
    syndrome = hamming(code[DATA_WIDTH-1:0]) ^ code[DATA_WIDTH+:CHECK_WIDTH];
    data = code[DATA_WIDTH-1:0];
    if (!code_odd(code)) return syndrome == '0 ? code : '0;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      if (CHECK_WIDTH'(data_column[index]) == syndrome) data[index] = !data[index];
    end
    return encode(data);
  endfunction

  // Model of the table, the kept copies and the maintenance pipeline

  row_t                             memory         [BTB_SETS];
  bit                               copy_valid     [       2];
  logic         [BTB_SET_WIDTH-1:0] copy_set       [       2];
  logic                             copy_half;
  logic         [BTB_TAG_WIDTH-1:0] copy_tag       [       2];
  row_t                             copy_row       [       2];
  bit                               copy_read      [       2];
  array_error_t                     expected_error;
  bit                               offline_seen;

  typedef struct {
    bit                            valid;
    maint_op_e                     op;
    logic [MAINT_BANK_WIDTH-1:0]   bank;
    logic [BTB_BANK_ROW_WIDTH-1:0] row;
    bit                            background;
    bit                            drop;
    row_t                          data;
  } check_stage_t;

  check_stage_t stage_m1;
  bit stage_m2_valid;
  maint_response_t stage_m2_response;
  bit stage_m2_write;
  logic [MAINT_BANK_WIDTH-1:0] stage_m2_bank;
  logic [BTB_BANK_ROW_WIDTH-1:0] stage_m2_row;
  row_t stage_m2_data;

  int unsigned failures = 0;
  bit update_done;

  // Rules that the random run must exercise
  string required[] = '{
      "lookup lost its bank",
      "lookup of offline row",
      "forced taken in scrub hold",
      "forced refused by scrub write",
      "idle refused by lookup or training",
      "repair refused by scrub",
      "forced training waits",
      "training dropped offline",
      "repair dropped offline",
      "scrub dropped offline",
      "copy dropped offline",
      "copy updated by maintenance write",
      "copy updated by scrub",
      "read mismatch",
      "read match",
      "corrected reported",
      "detected reported",
      "retired way masked",
      "retired way scrubbed as read",
      "invalidate of all banks",
      "MAINT_WRITE forced",
      "MAINT_WRITE unforced",
      "MAINT_READ forced",
      "MAINT_READ unforced",
      "MAINT_SCRUB unforced",
      "MAINT_INVALIDATE forced",
      "MAINT_INVALIDATE unforced",
      "scrub corrected way 0",
      "scrub corrected way 1",
      "scrub corrected way 2",
      "scrub corrected way 3",
      "scrub zeroed way 0",
      "scrub zeroed way 1",
      "scrub zeroed way 2",
      "scrub zeroed way 3"
  };
  int unsigned coverage[string];

  function automatic void fail(string message);
    /*verilator no_inline_task*/
    failures++;
    if (failures <= 20) $error("%0t: %s", $time, message);
  endfunction

  function automatic void count(string name);
    /*verilator no_inline_task*/
    if (coverage.exists(name)) coverage[name]++;
    else coverage[name] = 1;
  endfunction

  function automatic int unsigned set_of(int unsigned bank, int unsigned row);
    /*verilator no_inline_task*/
    return row * BTB_BANKS + bank;
  endfunction

  function automatic bit is_offline(int unsigned bank, int unsigned row);
    /*verilator no_inline_task*/
    return maint.offline.valid && maint.offline.bank == bank &&
        maint.offline.slice == MAINT_SLICE_WIDTH'(row / MAINT_SLICE_ROWS);
  endfunction

  // Backdoor on one bank
  function automatic void bank_poke(int unsigned bank, int unsigned row, row_t data);
    /*verilator no_inline_task*/
    case (bank)
      0: dut.g_bank[0].u_ram.poke(row, data);
      1: dut.g_bank[1].u_ram.poke(row, data);
      2: dut.g_bank[2].u_ram.poke(row, data);
      default: dut.g_bank[3].u_ram.poke(row, data);
    endcase
  endfunction

  function automatic row_t bank_peek(int unsigned bank, int unsigned row);
    /*verilator no_inline_task*/
    case (bank)
      0: return dut.g_bank[0].u_ram.peek(row);
      1: return dut.g_bank[1].u_ram.peek(row);
      2: return dut.g_bank[2].u_ram.peek(row);
      default: return dut.g_bank[3].u_ram.peek(row);
    endcase
  endfunction

  function automatic void bank_flip(int unsigned bank, int unsigned row, int unsigned bit_index);
    /*verilator no_inline_task*/
    case (bank)
      0: dut.g_bank[0].u_ram.flip_bit(row, bit_index);
      1: dut.g_bank[1].u_ram.flip_bit(row, bit_index);
      2: dut.g_bank[2].u_ram.flip_bit(row, bit_index);
      default: dut.g_bank[3].u_ram.flip_bit(row, bit_index);
    endcase
  endfunction

  function automatic void flip(int unsigned set, int unsigned bit_index);
    /*verilator no_inline_task*/
    bank_flip(set % BTB_BANKS, set / BTB_BANKS, bit_index);
    memory[set][bit_index/CODE_WIDTH][bit_index%CODE_WIDTH] ^= 1'b1;
  endfunction

  // Stimulus pool: consecutive windows, so set B of one is set A of the next
  localparam logic [PC_WIDTH-1:0] POOL_BASE = 40'h00_1234_5000;

  function automatic logic [PC_WIDTH-1:0] pool_window(int unsigned index);
    /*verilator no_inline_task*/
    return POOL_BASE + PC_WIDTH'(index * WINDOW_BYTES);
  endfunction

  // Set of a pool window as a block starting in a random half of it reads it
  function automatic int unsigned pool_set(int unsigned index);
    /*verilator no_inline_task*/
    logic [PC_WIDTH-1:0] window;
    window = pool_window(index);
    return kh_ref_pkg::reference_btb_set(
        window + PC_WIDTH'(BTB_START_BYTES * $urandom_range(BTB_START_CLASSES - 1, 0)), window);
  endfunction

  function automatic btb_entry_t random_entry(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    btb_entry_t entry;
    entry = btb_entry_t'({$urandom, $urandom});
    entry.valid = $urandom_range(3, 0) != 0;
    entry.cfi = cfi_kind_e'($urandom_range(6, 1));
    if ($urandom_range(3, 0) != 0) entry.tag = kh_ref_pkg::reference_btb_tag(window);
    return entry;
  endfunction

  function automatic row_t random_row(logic [PC_WIDTH-1:0] window);
    /*verilator no_inline_task*/
    row_t row;
    for (int unsigned way = 0; way < BTB_WAYS; way++)
    row[way] = encode(data_t'(random_entry(window)));
    return row;
  endfunction

  // Fill every row with clean entries, then give the pool windows their rows in every start half
  function automatic void fill_table();
    /*verilator no_inline_task*/
    for (int unsigned set = 0; set < BTB_SETS; set++) begin
      memory[set] = random_row(
          POOL_BASE + PC_WIDTH'((set - kh_ref_pkg::reference_btb_set(POOL_BASE, POOL_BASE)) * WINDOW_BYTES));
      bank_poke(set % BTB_BANKS, set / BTB_BANKS, memory[set]);
    end
    for (int unsigned index = 0; index <= POOL_WINDOWS; index++) begin
      for (int unsigned start = 1; start < BTB_START_CLASSES; start++) begin
        int unsigned set;
        set = kh_ref_pkg::reference_btb_set(pool_window(index) + PC_WIDTH'(BTB_START_BYTES * start),
                                            pool_window(index));
        memory[set] = random_row(pool_window(index));
        bank_poke(set % BTB_BANKS, set / BTB_BANKS, memory[set]);
      end
    end
  endfunction

  // One cycle of the model: check the outputs, then take the actions of the cycle
  function automatic void model_cycle();
    /*verilator no_inline_task*/
    logic [BTB_BANKS-1:0] hold_bank, write_bank, request_bank, blocked, maint_bank, high_bank;
    logic [BTB_BANKS-1:0] lookup_bank, busy_bank, update_bank_mask;
    bit request_high, request_repair, expected_request_ready, request_taken;
    bit update_offline, expected_update_ready;
    logic [BTB_SET_WIDTH-1:0] lookup_set[2];
    bit reuse[2], read[2];
    int           reuse_slot  [        2];
    row_t         new_row     [        2];
    int unsigned  update_set;
    row_t         written     [BTB_BANKS];
    bit           bank_written[BTB_BANKS];
    int unsigned  written_row [BTB_BANKS];
    array_error_t next_error;
    bit           scrub_write;
    int unsigned  scrub_bank;
    int unsigned  scrub_row;
    row_t         scrub_data;

    // The scrub write of this cycle is the stage as it stands at the start of the cycle
    scrub_write = stage_m2_write;
    scrub_bank  = stage_m2_bank;
    scrub_row   = stage_m2_row;
    scrub_data  = stage_m2_data;

    // Ways of P1
    for (int unsigned set = 0; set < 2; set++) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        btb_way_t   seen;
        btb_entry_t entry;
        bit hit, error;
        seen  = ways_p1[set*BTB_WAYS+way];
        entry = btb_entry_t'(copy_row[set][way][DATA_WIDTH-1:0]);
        hit   = copy_valid[set] && !retired[way] && entry.valid && entry.tag == copy_tag[set];
        error = copy_valid[set] && !retired[way] && code_error(copy_row[set][way]);
        if (seen.hit !== hit || seen.error !== error) begin
          fail($sformatf(
               "set %0d way %0d: hit %b error %b, expected %b %b",
               set,
               way,
               seen.hit,
               seen.error,
               hit,
               error
               ));
        end
        if (copy_valid[set] && seen.entry !== entry) begin
          fail($sformatf("set %0d way %0d: entry %h, expected %h", set, way, seen.entry, entry));
        end
        if (copy_valid[set] && retired[way] && entry.valid && entry.tag == copy_tag[set]) begin
          count("retired way masked");
        end
        if (hit && error) count("hit with error");
      end
    end

    // Error report, response and offline handshake
    if (report.error !== expected_error) begin
      fail($sformatf("error report %p, expected %p", report.error, expected_error));
    end
    if (report.response_valid !== stage_m2_valid ||
        (stage_m2_valid && report.response !== stage_m2_response)) begin
      fail($sformatf(
           "response %b %p, expected %b %p",
           report.response_valid,
           report.response,
           stage_m2_valid,
           stage_m2_response
           ));
    end
    if (report.offline_ready !== (offline_seen && maint.offline.valid)) begin
      fail($sformatf("offline_ready %b", report.offline_ready));
    end

    // Users of each bank by rank
    hold_bank  = '0;
    write_bank = '0;
    if (stage_m1.valid && stage_m1.op == MAINT_SCRUB && !stage_m1.drop)
      hold_bank[stage_m1.bank] = 1;
    if (stage_m2_write) write_bank[stage_m2_bank] = 1;

    request_repair = maint.request.op inside {MAINT_SCRUB, MAINT_INVALIDATE};
    request_high   = maint.request.forced || request_repair;
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      request_bank[bank] = (maint.request.op == MAINT_INVALIDATE && maint.request.all_banks) ||
          maint.request.bank == bank;
      if (request_repair && is_offline(bank, maint.request.row[BTB_BANK_ROW_WIDTH-1:0])) begin
        if (request_bank[bank] && maint.request_valid) count("repair dropped offline");
        request_bank[bank] = 0;
      end
    end

    lookup_set[0] = kh_ref_pkg::reference_btb_set(lookup_pc, lookup_pc);
    lookup_set[1] = kh_ref_pkg::reference_btb_set(lookup_pc,
                                                  window_base(lookup_pc) + PC_WIDTH'(WINDOW_BYTES));
    lookup_bank   = '0;
    for (int unsigned set = 0; set < 2; set++) begin
      reuse[set] = 0;
      reuse_slot[set] = 0;
      for (int slot = 1; slot >= 0; slot--) begin
        if (copy_valid[slot] && copy_set[slot] == lookup_set[set]) begin
          reuse[set] = 1;
          reuse_slot[set] = slot;
        end
      end
      if (lookup_valid && !reuse[set] && !is_offline(
              lookup_set[set] % BTB_BANKS, lookup_set[set] / BTB_BANKS
          )) begin
        lookup_bank[lookup_set[set]%BTB_BANKS] = 1;
      end
    end

    update_set = update.set;
    update_offline = is_offline(update_set % BTB_BANKS, update_set / BTB_BANKS);
    update_bank_mask = '0;
    if (update_valid && !update_offline) update_bank_mask[update_set%BTB_BANKS] = 1;

    blocked = write_bank;
    if (!maint.request.forced || maint.request.op == MAINT_SCRUB) blocked |= hold_bank;
    if (!request_high) blocked |= lookup_bank | update_bank_mask;
    expected_request_ready = (request_bank & blocked) == '0;
    if (report.request_ready !== expected_request_ready) begin
      fail($sformatf(
           "request_ready %b, expected %b for %p",
           report.request_ready,
           expected_request_ready,
           maint.request
           ));
    end
    if (maint.request_valid && !expected_request_ready) begin
      if (maint.request.forced) count("forced refused by scrub write");
      else if (!request_high && (request_bank & (lookup_bank | update_bank_mask)) != '0)
        count("idle refused by lookup or training");
      else count("repair refused by scrub");
    end
    if (maint.request_valid && maint.request.forced && expected_request_ready &&
        (request_bank & hold_bank) != '0) begin
      count("forced taken in scrub hold");
    end
    request_taken = maint.request_valid && expected_request_ready;
    maint_bank = request_taken ? request_bank : '0;
    high_bank = request_high ? maint_bank : '0;
    busy_bank = high_bank | hold_bank | write_bank;

    // Lookup reads on free banks; a set that loses its bank or is offline reads as a miss
    for (int unsigned set = 0; set < 2; set++) begin
      int unsigned bank;
      bank = lookup_set[set] % BTB_BANKS;
      read[set] = lookup_valid && !reuse[set] && !is_offline(bank, lookup_set[set] / BTB_BANKS) &&
          !busy_bank[bank];
      if (lookup_valid && !reuse[set] && busy_bank[bank]) count("lookup lost its bank");
      if (lookup_valid && !reuse[set] && is_offline(bank, lookup_set[set] / BTB_BANKS)) begin
        count("lookup of offline row");
      end
      if (read[set]) lookup_bank[bank] = 1;
      else if (lookup_valid && !reuse[set]) lookup_bank[bank] = 0;
    end

    expected_update_ready = update_offline ||
        !(busy_bank[update_set%BTB_BANKS] || lookup_bank[update_set%BTB_BANKS]);
    if (update_valid && update_ready !== expected_update_ready) begin
      fail($sformatf("update_ready %b, expected %b", update_ready, expected_update_ready));
    end
    if (update_valid && update.force_write && !expected_update_ready)
      count("forced training waits");
    if (update_valid && update_offline) count("training dropped offline");

    // Error report of the sets that P1 read from a bank in this cycle
    next_error = '0;
    next_error.index = ERROR_INDEX_WIDTH'({copy_half, copy_set[0]});
    for (int unsigned set = 0; set < 2; set++) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        if (copy_read[set] && !retired[way] && code_error(copy_row[set][way])) begin
          if (code_odd(copy_row[set][way])) next_error.corrected[set*BTB_WAYS+way] = 1;
          else next_error.detected[set*BTB_WAYS+way] = 1;
        end
      end
    end
    next_error.valid = next_error.corrected != '0 || next_error.detected != '0;
    if (next_error.corrected != '0) count("corrected reported");
    if (next_error.detected != '0) count("detected reported");

    // Answer the check stage
    stage_m2_valid = stage_m1.valid;
    stage_m2_write = stage_m1.valid && stage_m1.op == MAINT_SCRUB && !stage_m1.drop;
    stage_m2_bank = stage_m1.bank;
    stage_m2_row = stage_m1.row;
    stage_m2_response = '0;
    stage_m2_response.op = stage_m1.op;
    stage_m2_response.bank = stage_m1.bank;
    stage_m2_response.row = MAINT_ROW_WIDTH'(stage_m1.row);
    if (stage_m1.valid && stage_m1.op == MAINT_READ) begin
      bit found;
      found = 0;
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        for (int unsigned bit_index = 0; bit_index < CODE_WIDTH; bit_index++) begin
          if (!retired[way] && stage_m1.data[way][bit_index] != stage_m1.background) begin
            stage_m2_response.mismatch = 1;
            stage_m2_response.mismatch_groups[way] = 1;
            if (!found)
              stage_m2_response.mismatch_bit = MAINT_BIT_WIDTH'(way * CODE_WIDTH + bit_index);
            found = 1;
          end
        end
      end
      count(found ? "read mismatch" : "read match");
    end
    if (stage_m1.valid && stage_m1.op == MAINT_SCRUB) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        stage_m2_data[way] = stage_m1.data[way];
        if (!retired[way]) stage_m2_data[way] = repair(stage_m1.data[way]);
        if (!stage_m1.drop && code_error(stage_m1.data[way])) begin
          if (retired[way]) count("retired way scrubbed as read");
          else if (code_odd(stage_m1.data[way])) count($sformatf("scrub corrected way %0d", way));
          else count($sformatf("scrub zeroed way %0d", way));
        end
      end
      if (stage_m1.drop) count("scrub dropped offline");
    end

    // Take a read or scrub into the check stage
    stage_m1.valid = request_taken && maint.request.op inside {MAINT_READ, MAINT_SCRUB};
    stage_m1.op = maint.request.op;
    stage_m1.bank = maint.request.bank;
    stage_m1.row = maint.request.row[BTB_BANK_ROW_WIDTH-1:0];
    stage_m1.background = maint.request.background;
    stage_m1.drop = request_bank == '0;
    stage_m1.data = memory[set_of(maint.request.bank, stage_m1.row)];
    // Name the mode through if and else, because a conditional of two string literals pads the
    // shorter one with null bytes that some simulators print as spaces
    if (request_taken && maint.request.forced) count({maint.request.op.name(), " forced"});
    else if (request_taken) count({maint.request.op.name(), " unforced"});
    if (request_taken && maint.request.op == MAINT_INVALIDATE && maint.request.all_banks) begin
      count("invalidate of all banks");
    end

    // Bank writes of this cycle
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      bank_written[bank] = 0;
      written_row[bank] = 0;
      written[bank] = '0;
    end
    if (scrub_write) begin
      bank_written[scrub_bank] = 1;
      written_row[scrub_bank] = scrub_row;
      written[scrub_bank] = scrub_data;
    end
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      if (maint_bank[bank] && maint.request.op inside {MAINT_WRITE, MAINT_INVALIDATE}) begin
        bank_written[bank] = 1;
        written_row[bank] = maint.request.row[BTB_BANK_ROW_WIDTH-1:0];
        written[bank] = maint.request.op == MAINT_WRITE ?
            {BTB_BANKS * CODE_WIDTH{maint.request.background}} : '0;
      end
    end
    if (update_valid && expected_update_ready && !update_offline) begin
      bank_written[update_set%BTB_BANKS] = 1;
      written_row[update_set%BTB_BANKS]  = update_set / BTB_BANKS;
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        written[update_set%BTB_BANKS][way] = encode(data_t'(update.ways[way]));
      end
    end

    // New copies: reused sets keep their row, read sets take the bank's row, others are dropped
    if (lookup_valid) begin
      for (int unsigned set = 0; set < 2; set++) begin
        new_row[set] = reuse[set] ? copy_row[reuse_slot[set]] : memory[lookup_set[set]];
      end
      for (int unsigned set = 0; set < 2; set++) begin
        copy_valid[set] = reuse[set] || read[set];
        copy_set[set] = lookup_set[set];
        copy_half = lookup_pc[WINDOW_OFFSET_WIDTH-1];
        copy_tag[set] = set == 0 ? kh_ref_pkg::reference_btb_tag(lookup_pc) :
            kh_ref_pkg::reference_btb_tag(lookup_pc + PC_WIDTH'(WINDOW_BYTES));
        copy_row[set] = new_row[set];
        copy_read[set] = read[set];
      end
    end else begin
      copy_read[0] = 0;
      copy_read[1] = 0;
    end

    // Apply the writes to the table and to every copy
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      if (bank_written[bank]) begin
        memory[set_of(bank, written_row[bank])] = written[bank];
        for (int unsigned set = 0; set < 2; set++) begin
          if (copy_set[set] == set_of(bank, written_row[bank])) begin
            copy_row[set] = written[bank];
            if (copy_valid[set] && maint_bank[bank]) count("copy updated by maintenance write");
            if (copy_valid[set] && scrub_write && bank == scrub_bank) begin
              count("copy updated by scrub");
            end
          end
        end
      end
    end

    // Drop copies of offline rows
    for (int unsigned set = 0; set < 2; set++) begin
      if (is_offline(copy_set[set] % BTB_BANKS, copy_set[set] / BTB_BANKS)) begin
        if (copy_valid[set]) count("copy dropped offline");
        copy_valid[set] = 0;
      end
    end

    if (update_valid && expected_update_ready) update_done = 1;
    expected_error = next_error;
    offline_seen   = maint.offline.valid;
  endfunction

  // Stimulus

  int unsigned offline_left = 0;
  int unsigned directed_way = 0;
  bit          launched_before = 0;

  task automatic drive_cycle(bit directed);
    /*verilator no_inline_task*/
    bit forced_now;

    // Flip one or two bits of a pool row now and then
    if (!directed && $urandom_range(99, 0) < 3) begin
      int unsigned set, way, first, second;
      set   = pool_set($urandom_range(POOL_WINDOWS, 0));
      way   = $urandom_range(BTB_WAYS - 1, 0);
      first = $urandom_range(CODE_WIDTH - 1, 0);
      flip(set, way * CODE_WIDTH + first);
      if ($urandom_range(1, 0)) begin
        second = (first + $urandom_range(CODE_WIDTH - 1, 1)) % CODE_WIDTH;
        flip(set, way * CODE_WIDTH + second);
      end
    end

    // Offline slice
    if (offline_left > 0) begin
      offline_left--;
      if (offline_left == 0) maint.offline = '0;
    end else if (!directed && $urandom_range(999, 0) < 8) begin
      int unsigned set;
      set = pool_set($urandom_range(POOL_WINDOWS, 0));
      maint.offline.valid = 1;
      maint.offline.bank = set % BTB_BANKS;
      maint.offline.slice = MAINT_SLICE_WIDTH'((set / BTB_BANKS) / MAINT_SLICE_ROWS);
      offline_left = $urandom_range(80, 10);
    end

    // Retired ways
    if (!directed && $urandom_range(999, 0) < 4) begin
      retired = '0;
      if ($urandom_range(1, 0)) retired[$urandom_range(BTB_WAYS-1, 0)] = 1;
      if ($urandom_range(3, 0) == 0) retired[$urandom_range(BTB_WAYS-1, 0)] = 1;
    end

    // Maintenance request
    maint.request_valid = 0;
    if (!directed && $urandom_range(99, 0) < 30) begin
      int unsigned set;
      maint.request_valid = 1;
      maint.request = '0;
      maint.request.op = maint_op_e'($urandom_range(3, 0));
      maint.request.forced = $urandom_range(9, 0) < 3;
      maint.request.all_banks = maint.request.op == MAINT_INVALIDATE && $urandom_range(3, 0) == 0;
      maint.request.background = $urandom_range(1, 0);
      if ($urandom_range(9, 0) < 8) set = pool_set($urandom_range(POOL_WINDOWS, 0));
      else set = $urandom_range(BTB_SETS - 1, 0);
      maint.request.bank = set % BTB_BANKS;
      maint.request.row  = MAINT_ROW_WIDTH'(set / BTB_BANKS);
      // BIST never forces a write on a row whose scrub is in progress
      if (maint.request.forced && stage_m1.valid && stage_m1.op == MAINT_SCRUB &&
          maint.request.op != MAINT_READ &&
          (stage_m1.row == maint.request.row[BTB_BANK_ROW_WIDTH-1:0])) begin
        maint.request.op = MAINT_READ;
      end
      // A background of ones is a March pattern, kept rare so that the table stays readable
      if (maint.request.op == MAINT_WRITE && $urandom_range(3, 0) != 0)
        maint.request.background = 0;
    end
    forced_now = maint.request_valid && maint.request.forced;

    // Training write, held until taken
    if (update_done) begin
      update_valid = 0;
      update_done  = 0;
    end
    if (!update_valid && !directed && $urandom_range(99, 0) < 15) begin
      logic [PC_WIDTH-1:0] window;
      window = pool_window($urandom_range(POOL_WINDOWS, 0));
      update_valid = 1;
      update.force_write = 0;
      update.set = kh_ref_pkg::reference_btb_set(
          window + PC_WIDTH'(BTB_START_BYTES * $urandom_range(BTB_START_CLASSES - 1, 0)), window);
      for (int unsigned way = 0; way < BTB_WAYS; way++) update.ways[way] = random_entry(window);
    end
    if (update_valid && !update.force_write && $urandom_range(9, 0) == 0) update.force_write = 1;

    // Lookup, or a held P1; the controller and a forced write hold P0
    hold_p1 = 0;
    lookup_valid = 0;
    if (!directed && launched_before && $urandom_range(9, 0) < 2) begin
      hold_p1 = 1;
    end else if (!forced_now && !(update_valid && update.force_write) && $urandom_range(
            9, 0
        ) < (directed ? 3 : 7)) begin
      lookup_valid = 1;
      lookup_pc = pool_window($urandom_range(POOL_WINDOWS - 1, 0)) +
          PC_WIDTH'(2 * $urandom_range(WINDOW_HALFWORDS - 1, 0));
      if ($urandom_range(9, 0) == 0) lookup_pc = {$urandom, $urandom} & ~PC_WIDTH'(1);
      launched_before = 1;
    end
  endtask

  // Directed scrub of one row: one flipped bit or two in a way, the other ways clean
  task automatic directed_scrub(int unsigned way, int unsigned bits, bit retire);
    /*verilator no_inline_task*/
    int unsigned set, first;
    @(negedge clk);
    set = kh_ref_pkg::reference_btb_set(pool_window(3), pool_window(3));
    memory[set] = random_row(pool_window(3));
    bank_poke(set % BTB_BANKS, set / BTB_BANKS, memory[set]);
    first = $urandom_range(CODE_WIDTH - 2, 0);
    flip(set, way * CODE_WIDTH + first);
    if (bits == 2) flip(set, way * CODE_WIDTH + first + 1);
    retired = retire ? retire_mask_t'(1 << way) : '0;
    maint.request_valid = 1;
    maint.request = '0;
    maint.request.op = MAINT_SCRUB;
    maint.request.bank = set % BTB_BANKS;
    maint.request.row = MAINT_ROW_WIDTH'(set / BTB_BANKS);
    forever begin
      drive_cycle(1);
      maint.request_valid = 1;
      #1;
      model_cycle();
      if (report.request_ready) break;
      @(negedge clk);
    end
    repeat (4) begin
      @(negedge clk);
      drive_cycle(1);
      maint.request_valid = 0;
      #1;
      model_cycle();
    end
    if (bank_peek(set % BTB_BANKS, set / BTB_BANKS) !== memory[set]) begin
      fail($sformatf(
           "scrub of way %0d with %0d flipped bits left %h, expected %h",
           way,
           bits,
           bank_peek(
               set % BTB_BANKS, set / BTB_BANKS
           ),
           memory[set]
           ));
    end
    if (!retire && code_error(memory[set][way])) fail("model left an error after a scrub");

    // Release the retired way at the start of a modelled cycle. Released between a model cycle and
    // its clock edge, it would let the design report a way that the model still takes as retired.
    @(negedge clk);
    retired = '0;
    drive_cycle(1);
    #1;
    model_cycle();
  endtask

  initial begin
    int unsigned cycles;
    build_columns();
    maint = '0;
    retired = '0;
    lookup_valid = 0;
    lookup_pc = '0;
    hold_p1 = 0;
    update_valid = 0;
    update = '0;
    update_done = 0;
    copy_valid = '{0, 0};
    copy_set = '{0, 0};
    copy_half = 0;
    copy_tag = '{0, 0};
    copy_read = '{0, 0};
    stage_m1 = '{default: 0};
    stage_m2_valid = 0;
    stage_m2_write = 0;
    stage_m2_response = '0;
    expected_error = '0;
    offline_seen = 0;

    // Check the model's code against the design's package once
    for (int trial = 0; trial < 200; trial++) begin
      data_t data;
      data = data_t'({$urandom, $urandom});
      if (encode(data) !== kh_ecc_pkg::secded_encode(data)) fail("code tables differ");
    end

    #1 rst_n = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    fill_table();
    $display("table filled, %0d random cycles", CYCLES);

    for (cycles = 0; cycles < CYCLES; cycles++) begin
      @(negedge clk);
      drive_cycle(0);
      #1;
      model_cycle();
      if (cycles % 10000 == 9999) $display("%0d cycles, %0d failures", cycles + 1, failures);
    end

    // Scrub each way with one flipped bit and with two, and a retired way
    while (offline_left > 0 || update_valid) begin
      @(negedge clk);
      drive_cycle(1);
      #1;
      model_cycle();
    end
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      directed_scrub(way, 1, 0);
      directed_scrub(way, 2, 0);
      directed_scrub(way, 2, 1);
    end
    $display("directed scrubs done");

    // Compare the whole table
    for (int unsigned set = 0; set < BTB_SETS; set++) begin
      if (bank_peek(set % BTB_BANKS, set / BTB_BANKS) !== memory[set]) begin
        fail($sformatf(
             "set %0d holds %h, expected %h",
             set,
             bank_peek(
                 set % BTB_BANKS, set / BTB_BANKS
             ),
             memory[set]
             ));
      end
    end

    // Every rule must have been exercised
    foreach (required[index]) begin
      if (!coverage.exists(required[index])) fail($sformatf("never seen: %s", required[index]));
    end
    foreach (coverage[name]) $display("  %s: %0d", name, coverage[name]);
    $display("%0d failures", failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end


  // Cycle watchdog
  initial begin
    repeat (CYCLES + 20000) @(posedge clk);
    $error("watchdog: the test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
