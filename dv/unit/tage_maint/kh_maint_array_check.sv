// Random check of one maintained array against a cycle model

module kh_maint_array_check
  import kh_safety_pkg::*;
#(
    parameter string       NAME      = "array",
    parameter int unsigned BANK_ROWS = 128,
    parameter int unsigned WIDTH     = 32,
    parameter int unsigned UNITS     = 2,
    parameter int unsigned CYCLES    = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned failures
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned ROW_WIDTH = $clog2(BANK_ROWS);
  localparam int unsigned INDEX_WIDTH = ROW_WIDTH + 1;
  localparam int unsigned UNIT_WIDTH = WIDTH / UNITS;
  localparam int unsigned HOT_ROWS = 6;
  localparam int unsigned PIPE = 2;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [UNITS-1:0] units_t;

  logic                                           rst_n;
  array_maint_t                                   maint;
  array_report_t                                  report;
  logic                                           lookup_valid;
  logic          [INDEX_WIDTH-1:0]                lookup_index;
  word_t                                          row_p1;
  units_t                                         errors_p1;
  logic                                           write_valid;
  logic          [INDEX_WIDTH-1:0]                write_index;
  word_t                                          write_data;
  logic                                           write_ready;
  logic          [      BANKS-1:0]                ram_enable;
  logic          [      BANKS-1:0]                ram_write_enable;
  logic          [      BANKS-1:0][ROW_WIDTH-1:0] ram_address;
  word_t         [      BANKS-1:0]                ram_write_data;
  word_t         [      BANKS-1:0]                ram_read_data;

  kh_maint_array #(
      .BANKS    (BANKS),
      .BANK_ROWS(BANK_ROWS),
      .WIDTH    (WIDTH),
      .UNITS    (UNITS)
  ) u_dut (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .unit_array_maint          (maint),
      .array_unit_report         (report),
      .unit_array_lookup_valid_p0(lookup_valid),
      .unit_array_lookup_index_p0(lookup_index),
      .array_unit_row_p1         (row_p1),
      .array_unit_errors_p1      (errors_p1),
      .unit_array_write_valid    (write_valid),
      .unit_array_write_index    (write_index),
      .unit_array_write_data     (write_data),
      .array_unit_write_ready    (write_ready),
      .array_ram_enable          (ram_enable),
      .array_ram_write_enable    (ram_write_enable),
      .array_ram_address         (ram_address),
      .array_ram_write_data      (ram_write_data),
      .ram_array_read_data       (ram_read_data)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_ram
    kh_maint_test_ram #(
        .DEPTH(BANK_ROWS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (ram_enable[bank]),
        .write_enable(ram_write_enable[bank]),
        .address     (ram_address[bank]),
        .write_data  (ram_write_data[bank]),
        .read_data   (ram_read_data[bank])
    );
  end

  // Model state
  word_t           memory              [   BANKS] [BANK_ROWS];
  logic            scrub_read          [   BANKS];
  int unsigned     scrub_read_row      [   BANKS];
  word_t           scrub_read_data     [   BANKS];
  logic            scrub_write         [   BANKS];
  int unsigned     scrub_write_row     [   BANKS];
  word_t           scrub_write_data    [   BANKS];
  logic            p1_valid;
  int unsigned     p1_bank;
  int unsigned     p1_row;
  word_t           p1_data;
  logic            response_valid_pipe [    PIPE];
  maint_response_t response_pipe       [    PIPE];
  logic            error_valid_pipe    [    PIPE];
  array_error_t    error_pipe          [    PIPE];
  logic            offline_last;
  int unsigned     hot_row             [HOT_ROWS];

  // Counts of the cases seen
  int unsigned     seen_lookup_lost;
  int unsigned     seen_offline_lookup;
  int unsigned     seen_scrub_repair;
  int unsigned     seen_read_mismatch;
  int unsigned     seen_error_report;
  int unsigned     seen_copy_update;
  int unsigned     seen_forced;
  int unsigned     seen_all_banks;
  int unsigned     seen_write_dropped;
  int unsigned     seen_idle_refused;

  function automatic units_t unit_errors(word_t word);
    units_t errors;
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      errors[unit] = ^word[unit*UNIT_WIDTH+:UNIT_WIDTH];
    end
    return errors;
  endfunction

  function automatic word_t repaired(word_t word);
    word_t  result = word;
    units_t errors = unit_errors(word);
    for (int unsigned unit = 0; unit < UNITS; unit++) begin
      if (errors[unit]) result[unit*UNIT_WIDTH+:UNIT_WIDTH] = '0;
    end
    return result;
  endfunction

  function automatic logic offline_row(maint_offline_t offline, int unsigned bank,
                                       int unsigned row);
    if (!offline.valid || int'(offline.bank) != bank) return 1'b0;
    if (BANK_ROWS <= MAINT_SLICE_ROWS) return 1'b1;
    return row / MAINT_SLICE_ROWS == int'(offline.slice);
  endfunction

  function automatic word_t random_word();
    word_t word = '0;
    for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) word |= WIDTH'($urandom) << lsb;
    return word;
  endfunction

  function automatic int unsigned random_row();
    if ($urandom_range(3) != 0) return hot_row[$urandom_range(HOT_ROWS-1)];
    return $urandom_range(BANK_ROWS - 1);
  endfunction

  task automatic fail(string message);
    failures++;
    if (failures <= 20) $display("FAIL %s at %0t: %s", NAME, $time, message);
  endtask

  // Drive a random cycle of the ports
  task automatic drive_cycle();
    maint_request_t request;

    lookup_valid = $urandom_range(1) == 1;
    lookup_index = INDEX_WIDTH'({random_row(), 1'(($urandom_range(1)))});

    if (!write_valid || write_ready) begin
      write_valid = $urandom_range(2) == 0;
      write_index = INDEX_WIDTH'({random_row(), 1'(($urandom_range(1)))});
      write_data  = random_word();
    end

    request             = '0;
    request.op          = maint_op_e'($urandom_range(3));
    request.forced      = !lookup_valid && $urandom_range(3) == 0;
    request.all_banks   = $urandom_range(3) == 0;
    request.background  = $urandom_range(1) == 1;
    request.bank        = MAINT_BANK_WIDTH'(($urandom_range(15) == 0) ? 2 : $urandom_range(1));
    request.row         = MAINT_ROW_WIDTH'(random_row());
    maint.request_valid = $urandom_range(4) < 2;
    maint.request       = request;

    // Offline rows change as a level now and then
    if ($urandom_range(60) == 0) begin
      maint.offline.valid = !maint.offline.valid;
      if (maint.offline.valid) begin
        maint.offline.bank  = MAINT_BANK_WIDTH'($urandom_range(1));
        maint.offline.slice = MAINT_SLICE_WIDTH'($urandom_range((BANK_ROWS + 63) / 64 - 1));
      end
    end
  endtask

  // Predict this cycle's port values, compare them and step the model
  task automatic check_and_step();
    maint_request_t  request;
    logic            held                 [BANKS];
    logic            bank_ready           [BANKS];
    logic            targets              [BANKS];
    logic            access               [BANKS];
    logic            high;
    logic            expected_ready;
    logic            taken;
    int unsigned     lookup_bank;
    int unsigned     lookup_row;
    logic            lookup_offline;
    logic            lookup_wants;
    logic            lookup_read;
    int unsigned     write_bank;
    int unsigned     write_row;
    logic            write_offline;
    logic            write_wants;
    logic            expected_write_ready;
    logic            write_fire;
    int unsigned     request_row;
    logic            written              [BANKS];
    int unsigned     written_row          [BANKS];
    word_t           written_data         [BANKS];
    logic            next_scrub_read      [BANKS];
    word_t           next_scrub_data      [BANKS];
    logic            next_response_valid;
    maint_response_t next_response;
    word_t           mismatch;

    request        = maint.request;
    request_row    = int'(request.row) % BANK_ROWS;
    high           = request.forced || request.op == MAINT_SCRUB || request.op == MAINT_INVALIDATE;

    lookup_bank    = lookup_index[0];
    lookup_row     = lookup_index >> 1;
    lookup_offline = offline_row(maint.offline, lookup_bank, lookup_row);
    lookup_wants   = lookup_valid && !lookup_offline;

    write_bank     = write_index[0];
    write_row      = write_index >> 1;
    write_offline  = offline_row(maint.offline, write_bank, write_row);
    write_wants    = write_valid && !write_offline;

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      held[bank] = scrub_read[bank] || scrub_write[bank];
      bank_ready[bank] = !held[bank] && (high ||
          (!(lookup_wants && lookup_bank == bank) && !(write_wants && write_bank == bank)));
      targets[bank] = int'(request.bank) == bank ||
          (request.all_banks && request.op == MAINT_INVALIDATE);
    end

    if (request.all_banks && request.op == MAINT_INVALIDATE) begin
      expected_ready = bank_ready[0] && bank_ready[1];
    end else if (request.bank < BANKS) begin
      expected_ready = bank_ready[request.bank];
    end else begin
      expected_ready = 1'b0;
    end
    taken = maint.request_valid && expected_ready;

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      access[bank] = taken && targets[bank] &&
          !((request.op == MAINT_SCRUB || request.op == MAINT_INVALIDATE) &&
            offline_row(maint.offline, bank, request_row));
    end

    lookup_read = lookup_wants && !held[lookup_bank] && !access[lookup_bank];
    expected_write_ready = write_offline || (!held[write_bank] &&
        !(access[write_bank] && high) && !(lookup_wants && lookup_bank == write_bank));
    write_fire = write_wants && expected_write_ready;

    // Compare the combinational outputs
    if (report.request_ready !== expected_ready) begin
      fail($sformatf(
           "request_ready %0b, expected %0b (op %s forced %0b bank %0d)",
           report.request_ready,
           expected_ready,
           request.op.name(),
           request.forced,
           request.bank
           ));
    end
    if (write_ready !== expected_write_ready) begin
      fail($sformatf("write ready %0b, expected %0b", write_ready, expected_write_ready));
    end
    if (p1_valid && (row_p1 !== p1_data || errors_p1 !== unit_errors(p1_data))) begin
      fail($sformatf(
           "P1 row %h errors %b, expected %h errors %b (bank %0d row %0d)",
           row_p1,
           errors_p1,
           p1_data,
           unit_errors(
               p1_data
           ),
           p1_bank,
           p1_row
           ));
    end
    if (report.response_valid !== response_valid_pipe[0] ||
        (response_valid_pipe[0] && report.response !== response_pipe[0])) begin
      fail($sformatf(
           "response %0b %p, expected %0b %p",
           report.response_valid,
           report.response,
           response_valid_pipe[0],
           response_pipe[0]
           ));
    end
    if (report.error.valid !== error_valid_pipe[0] ||
        (error_valid_pipe[0] && report.error !== error_pipe[0])) begin
      fail($sformatf(
           "error report %p, expected %0b %p", report.error, error_valid_pipe[0], error_pipe[0]));
    end
    if (report.offline_ready !== offline_last) begin
      fail($sformatf("offline_ready %0b, expected %0b", report.offline_ready, offline_last));
    end

    // Count the cases
    if (lookup_valid && lookup_offline) seen_offline_lookup++;
    if (lookup_wants && !lookup_read) seen_lookup_lost++;
    if (taken && request.forced) seen_forced++;
    if (taken && request.all_banks && request.op == MAINT_INVALIDATE) seen_all_banks++;
    if (write_valid && write_offline) seen_write_dropped++;
    if (maint.request_valid && !high && !expected_ready) seen_idle_refused++;

    // Writes of this cycle
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      written[bank] = 1'b0;
      written_row[bank] = 0;
      written_data[bank] = '0;
      if (scrub_write[bank]) begin
        written[bank] = 1'b1;
        written_row[bank] = scrub_write_row[bank];
        written_data[bank] = scrub_write_data[bank];
      end else if (access[bank] && request.op == MAINT_WRITE) begin
        written[bank] = 1'b1;
        written_row[bank] = request_row;
        written_data[bank] = {WIDTH{request.background}};
      end else if (access[bank] && request.op == MAINT_INVALIDATE) begin
        written[bank] = 1'b1;
        written_row[bank] = request_row;
      end else if (write_fire && write_bank == bank) begin
        written[bank] = 1'b1;
        written_row[bank] = write_row;
        written_data[bank] = write_data;
      end
    end

    // Reads of maintenance requests
    next_response_valid = 1'b0;
    next_response = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      next_scrub_read[bank] = access[bank] && request.op == MAINT_SCRUB;
      next_scrub_data[bank] = memory[bank][request_row];
    end
    if (taken && (request.op == MAINT_READ || request.op == MAINT_SCRUB)) begin
      next_response_valid = 1'b1;
      next_response.op = request.op;
      next_response.bank = request.bank;
      next_response.row = request.row;
      if (request.op == MAINT_READ) begin
        mismatch = memory[request.bank][request_row] ^ {WIDTH{request.background}};
        next_response.mismatch = mismatch != '0;
        next_response.mismatch_groups = MAINT_GROUPS'(mismatch != '0);
        for (int bit_index = WIDTH - 1; bit_index >= 0; bit_index--) begin
          if (mismatch[bit_index]) next_response.mismatch_bit = MAINT_BIT_WIDTH'(bit_index);
        end
        if (mismatch != '0) seen_read_mismatch++;
      end
    end

    // Lookup of this cycle and the kept copy of the last one
    if (lookup_valid) begin
      p1_valid = 1'b1;
      p1_bank  = lookup_bank;
      p1_row   = lookup_row;
      p1_data  = lookup_read ? memory[lookup_bank][lookup_row] : '0;
    end else if (p1_valid) begin
      if (offline_row(maint.offline, p1_bank, p1_row)) begin
        p1_data = '0;
      end else if (written[p1_bank] && written_row[p1_bank] == p1_row) begin
        p1_data = written_data[p1_bank];
        seen_copy_update++;
      end
    end

    // Step the pipelines
    for (int unsigned stage = 0; stage < PIPE - 1; stage++) begin
      response_valid_pipe[stage] = response_valid_pipe[stage+1];
      response_pipe[stage]       = response_pipe[stage+1];
      error_valid_pipe[stage]    = error_valid_pipe[stage+1];
      error_pipe[stage]          = error_pipe[stage+1];
    end
    response_valid_pipe[PIPE-1] = next_response_valid;
    response_pipe[PIPE-1]       = next_response;
    error_valid_pipe[PIPE-1]    = 1'b0;
    error_pipe[PIPE-1]          = '0;

    // A lookup read is checked in the next cycle and reported in the one after
    if (lookup_read && unit_errors(memory[lookup_bank][lookup_row]) != '0) begin
      error_valid_pipe[PIPE-1]    = 1'b1;
      error_pipe[PIPE-1].valid    = 1'b1;
      error_pipe[PIPE-1].index    = ERROR_INDEX_WIDTH'({ROW_WIDTH'(lookup_row), 1'(lookup_bank)});
      error_pipe[PIPE-1].detected = ERROR_UNITS'(unit_errors(memory[lookup_bank][lookup_row]));
      seen_error_report++;
    end

    // Scrub steps and the memory
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      scrub_write[bank] = scrub_read[bank];
      scrub_write_row[bank] = scrub_read_row[bank];
      scrub_write_data[bank] = repaired(scrub_read_data[bank]);
      if (scrub_read[bank] && scrub_write_data[bank] != scrub_read_data[bank]) seen_scrub_repair++;
      scrub_read[bank] = next_scrub_read[bank];
      scrub_read_row[bank] = request_row;
      scrub_read_data[bank] = next_scrub_data[bank];
      if (written[bank]) memory[bank][written_row[bank]] = written_data[bank];
    end

    offline_last = maint.offline.valid;
  endtask

  // Upset a stored bit in the RAM and in the model at once
  task automatic flip_random_bit();
    int unsigned bank = $urandom_range(1);
    int unsigned row = random_row();
    int unsigned bit_index = $urandom_range(WIDTH - 1);
    if (bank == 0) g_ram[0].u_ram.flip_bit(row, bit_index);
    else g_ram[1].u_ram.flip_bit(row, bit_index);
    memory[bank][row][bit_index] = !memory[bank][row][bit_index];
  endtask

  // Compare every stored row with the model
  task automatic compare_memory();
    word_t stored;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned row = 0; row < BANK_ROWS; row++) begin
        stored = (bank == 0) ? g_ram[0].u_ram.peek(row) : g_ram[1].u_ram.peek(row);
        if (stored !== memory[bank][row]) begin
          fail($sformatf(
               "bank %0d row %0d holds %h, expected %h", bank, row, stored, memory[bank][row]));
        end
      end
    end
  endtask

  initial begin
    done = 1'b0;
    failures = 0;
    rst_n = 1'b0;
    maint = '0;
    lookup_valid = 1'b0;
    lookup_index = '0;
    write_valid = 1'b0;
    write_index = '0;
    write_data = '0;
    p1_valid = 1'b0;
    p1_bank = 0;
    p1_row = 0;
    p1_data = '0;
    offline_last = 1'b0;
    {seen_lookup_lost, seen_offline_lookup, seen_scrub_repair, seen_read_mismatch} = '0;
    {seen_error_report, seen_copy_update, seen_forced, seen_all_banks} = '0;
    {seen_write_dropped, seen_idle_refused} = '0;
    for (int unsigned stage = 0; stage < PIPE; stage++) begin
      response_valid_pipe[stage] = 1'b0;
      response_pipe[stage] = '0;
      error_valid_pipe[stage] = 1'b0;
      error_pipe[stage] = '0;
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      scrub_read[bank] = 1'b0;
      scrub_write[bank] = 1'b0;
      scrub_read_row[bank] = 0;
      scrub_write_row[bank] = 0;
      scrub_read_data[bank] = '0;
      scrub_write_data[bank] = '0;
    end
    for (int unsigned row = 0; row < HOT_ROWS; row++) hot_row[row] = $urandom_range(BANK_ROWS - 1);
    hot_row[0] = 0;
    hot_row[1] = BANK_ROWS - 1;

    repeat (3) @(negedge clk);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned row = 0; row < BANK_ROWS; row++) begin
        memory[bank][row] = (bank == 0) ? g_ram[0].u_ram.peek(row) : g_ram[1].u_ram.peek(row);
      end
    end
    rst_n = 1'b1;

    $display("progress: %s, %0d rows a bank of %0d bits, %0d cycles of random traffic", NAME,
             BANK_ROWS, WIDTH, CYCLES);
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if ($urandom_range(40) == 0) flip_random_bit();
      drive_cycle();
      #1;
      check_and_step();
      if (cycle % 5000 == 4999) begin
        $display("progress: %s, %0d cycles, %0d failures", NAME, cycle + 1, failures);
      end
    end

    // Let the last scrubs finish, then compare the whole RAM
    @(negedge clk);
    maint.request_valid = 1'b0;
    lookup_valid = 1'b0;
    write_valid = 1'b0;
    repeat (4) begin
      #1;
      check_and_step();
      @(negedge clk);
    end
    compare_memory();

    $display("progress: %s seen: %0d lookups lost, %0d offline lookups, %0d scrub repairs", NAME,
             seen_lookup_lost, seen_offline_lookup, seen_scrub_repair);
    $display("progress: %s seen: %0d read mismatches, %0d error reports, %0d copy updates", NAME,
             seen_read_mismatch, seen_error_report, seen_copy_update);
    $display(
        "progress: %s seen: %0d forced, %0d all-bank invalidates, %0d dropped writes, %0d idle refusals",
        NAME, seen_forced, seen_all_banks, seen_write_dropped, seen_idle_refused);
    if (seen_lookup_lost == 0 || seen_offline_lookup == 0 || seen_scrub_repair == 0 ||
        seen_read_mismatch == 0 || seen_error_report == 0 || seen_copy_update == 0 ||
        seen_forced == 0 || seen_all_banks == 0 || seen_write_dropped == 0 ||
        seen_idle_refused == 0) begin
      fail("a case was never seen");
    end
    $display("progress: %s done with %0d failures", NAME, failures);
    done = 1'b1;
  end

endmodule
