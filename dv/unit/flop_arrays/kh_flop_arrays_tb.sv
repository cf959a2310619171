// Flop array maintenance unit testbench

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;

  localparam int unsigned ROUNDS = 8;
  localparam int unsigned ONLINE_CYCLES = 1500;
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned CYCLE_LIMIT = 200000;
  localparam int unsigned TAGS = 12;
  localparam int unsigned UBTB_WIDTH = $bits(ubtb_entry_t);
  localparam int unsigned RAS_WIDTH = $bits(ras_entry_t);

  typedef logic [UBTB_ENTRIES-1:0] tree_t;

  logic                           clk;
  logic                           rst_n;

  // Ports of the two arrays
  array_maint_t                   ubtb_maint;
  array_report_t                  ubtb_report;
  logic                           lookup_valid;
  logic            [PC_WIDTH-1:0] lookup_pc;
  ubtb_guess_t                    guess;
  logic                           ubtb_write_valid;
  logic                           ubtb_write_drop;
  ubtb_write_t                    ubtb_write;

  array_maint_t                   ras_maint;
  array_report_t                  ras_report;
  ras_checkpoint_t                checkpoint;
  logic                           update_valid;
  logic                           update_drop;
  logic                           update_push;
  logic                           update_pop;
  logic            [PC_WIDTH-1:0] push_address;
  logic                           repair_valid;
  ras_repair_t                    repair;

  kh_ubtb u_ubtb (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .safety_ubtb_maint       (ubtb_maint),
      .ubtb_safety_report      (ubtb_report),
      .bpu_ubtb_lookup_valid_p0(lookup_valid),
      .bpu_ubtb_lookup_pc_p0   (lookup_pc),
      .ubtb_bpu_guess_p0       (guess),
      .bpu_ubtb_write_valid_p3 (ubtb_write_valid),
      .bpu_ubtb_write_drop_p3  (ubtb_write_drop),
      .bpu_ubtb_write_p3       (ubtb_write)
  );

  kh_ras u_ras (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_ras_maint       (ras_maint),
      .ras_safety_report      (ras_report),
      .ras_bpu_checkpoint_p2  (checkpoint),
      .bpu_ras_update_valid_p2(update_valid),
      .bpu_ras_update_drop_p2 (update_drop),
      .bpu_ras_push_p2        (update_push),
      .bpu_ras_pop_p2         (update_pop),
      .bpu_ras_push_address_p2(push_address),
      .bpu_ras_repair_valid   (repair_valid),
      .bpu_ras_repair         (repair)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Model of both arrays, written from the unit documents and the maintenance rules
  ubtb_entry_t                         model_ubtb    [UBTB_ENTRIES];
  tree_t                               model_tree;
  ras_entry_t                          model_ras     [ RAS_ENTRIES];
  logic        [RAS_POINTER_WIDTH-1:0] model_pointer;

  typedef struct {
    logic                       valid;
    maint_op_e                  op;
    logic [MAINT_ROW_WIDTH-1:0] row;
    logic                       mismatch;
    logic [MAINT_BIT_WIDTH-1:0] mismatch_bit;
  } expected_response_t;

  // Responses due in one and in two cycles, per array
  expected_response_t ubtb_due[2];
  expected_response_t ras_due[2];
  logic ubtb_offline_q;
  logic ras_offline_q;
  array_error_t ubtb_error_expected;
  array_error_t ras_error_expected;

  int unsigned errors;
  int unsigned cycle;
  int unsigned reads_seen;
  int unsigned mismatches_seen;
  int unsigned ubtb_errors_seen;
  int unsigned ras_errors_seen;
  int unsigned hits_seen;
  int unsigned offline_drops_seen;
  int unsigned scrub_repairs_seen;

  task automatic fail(string what);
    errors++;
    if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [MAINT_BIT_WIDTH-1:0] lowest_bit(logic [127:0] difference);
    for (int unsigned bit_index = 0; bit_index < 128; bit_index++) begin
      if (difference[bit_index]) return MAINT_BIT_WIDTH'(bit_index);
    end
    return '0;
  endfunction

  function automatic tree_t touch(tree_t tree, int unsigned index);
    int unsigned node;
    node = 1;
    for (int level = 4; level >= 0; level--) begin
      tree[node] = !index[level];
      node = 2 * node + index[level];
    end
    return tree;
  endfunction

  function automatic int unsigned victim(tree_t tree);
    int unsigned node;
    int unsigned index;
    node  = 1;
    index = 0;
    for (int level = 4; level >= 0; level--) begin
      index = 2 * index + tree[node];
      node  = 2 * node + tree[node];
    end
    return index;
  endfunction

  function automatic logic [PC_WIDTH-1:0] tag_pc(int unsigned tag);
    return PC_WIDTH'({tag * 32'h0001_3579 + 32'h40, 1'b0});
  endfunction

  // Expected response of a read or scrub taken now
  function automatic expected_response_t take_read(maint_request_t request, logic [127:0] row_bits,
                                                   int unsigned width);
    expected_response_t response;
    logic [127:0] difference;
    difference = row_bits ^ {128{request.background}};
    difference &= (128'(1) << width) - 1'b1;
    response.valid = 1'b1;
    response.op = request.op;
    response.row = request.row;
    response.mismatch = request.op == MAINT_READ && difference != '0;
    response.mismatch_bit = response.mismatch ? lowest_bit(difference) : '0;
    return response;
  endfunction

  task automatic check_response(string name, array_report_t report, expected_response_t due);
    if (report.response_valid !== due.valid) begin
      fail($sformatf("%s response_valid %b, expected %b", name, report.response_valid, due.valid));
    end else if (due.valid) begin
      reads_seen++;
      if (due.mismatch) mismatches_seen++;
      if (report.response.op !== due.op || report.response.row !== due.row ||
          report.response.mismatch !== due.mismatch ||
          report.response.mismatch_groups !== MAINT_GROUPS'(due.mismatch) ||
          report.response.mismatch_bit !== due.mismatch_bit) begin
        fail($sformatf(
             "%s response op %0d row %0d mismatch %b bit %0d, expected op %0d row %0d mismatch %b bit %0d",
             name,
             report.response.op,
             report.response.row,
             report.response.mismatch,
             report.response.mismatch_bit,
             due.op,
             due.row,
             due.mismatch,
             due.mismatch_bit
             ));
      end
    end
  endtask

  // Stimulus state
  logic offline;
  int unsigned march_step;
  int unsigned march_row;
  logic march_done;

  // March C- as BIST runs it: elements of (read value, write value, direction)
  function automatic void march_request(output maint_request_t request, input int unsigned step,
                                        input int unsigned row, input int unsigned entries,
                                        output logic element_done);
    int unsigned element;
    int unsigned position;
    logic down;
    request = '0;
    element_done = 1'b0;
    // Element 0 writes 0 up; elements 1 to 4 read then write; element 5 reads 0
    element = step;
    position = row;
    down = element == 3 || element == 4;
    request.row = MAINT_ROW_WIDTH'(down ? entries - 1 - position / 2 : position / 2);
    if (element == 0) begin
      request.op = MAINT_WRITE;
      request.background = 1'b0;
      request.row = MAINT_ROW_WIDTH'(position);
      element_done = position == entries - 1;
    end else if (element == 5) begin
      request.op = MAINT_READ;
      request.background = 1'b0;
      request.row = MAINT_ROW_WIDTH'(position);
      element_done = position == entries - 1;
    end else begin
      request.op = position[0] ? MAINT_WRITE : MAINT_READ;
      request.background = (element == 1 || element == 3) ? position[0] : !position[0];
      element_done = position == 2 * entries - 1;
    end
  endfunction

  // Random request outside a slice
  function automatic maint_request_t random_request(int unsigned entries);
    maint_request_t request;
    request = '0;
    request.op = maint_op_e'($urandom_range(3));
    request.background = $urandom_range(1);
    request.row = MAINT_ROW_WIDTH'($urandom_range(entries - 1));
    return request;
  endfunction

  // One cycle: drive, predict, clock, compare
  logic ubtb_request_valid;
  logic ras_request_valid;
  logic ubtb_maint_busy;
  logic ras_maint_busy;

  task automatic step_cycle(input logic march_active);
    maint_request_t ubtb_request;
    maint_request_t ras_request;
    logic element_done;
    ubtb_entry_t next_ubtb[UBTB_ENTRIES];
    tree_t next_tree;
    ras_entry_t next_ras[RAS_ENTRIES];
    logic [RAS_POINTER_WIDTH-1:0] next_pointer;
    logic [UBTB_ENTRIES-1:0] hits;
    logic [UBTB_ENTRIES-1:0] tag_match;
    logic [UBTB_ENTRIES-1:0] error_clear;
    int unsigned hit_index;
    logic [TARGET_WIDTH-1:0] hit_next;
    logic hit_tagged;
    logic [UBTB_TAG_WIDTH-1:0] tag;
    logic store;
    int unsigned target;
    logic found;
    ubtb_entry_t written;
    ras_entry_t top;
    logic [RAS_POINTER_WIDTH-1:0] error_pointer;
    logic top_corrupt;
    logic ras_error;
    expected_response_t ubtb_now;
    expected_response_t ras_now;
    int unsigned flip_entry;
    int unsigned flip_bit;

    @(negedge clk);
    cycle++;

    // Flip a bit of a clean entry now and then, in the design and the model. Two flips in one
    // entry would restore even parity, which the checkers take as a clean entry changed, and the
    // checkers look at a row the cycle after maintenance wrote it, so those cycles are skipped.
    flip_entry = $urandom_range(UBTB_ENTRIES - 1);
    if ($urandom_range(99) < 2 && !(^model_ubtb[flip_entry]) && !ubtb_maint_busy) begin
      flip_bit = $urandom_range(UBTB_WIDTH - 1);
      model_ubtb[flip_entry][flip_bit] = !model_ubtb[flip_entry][flip_bit];
`ifdef VERILATOR
      u_ubtb.entry_q[flip_entry] = model_ubtb[flip_entry];
`else
      $deposit(u_ubtb.entry_q[flip_entry], model_ubtb[flip_entry]);
`endif
    end
    flip_entry = $urandom_range(RAS_ENTRIES - 1);
    if ($urandom_range(99) < 2 && !(^model_ras[flip_entry]) && !ras_maint_busy) begin
      flip_bit = $urandom_range(RAS_WIDTH - 1);
      model_ras[flip_entry][flip_bit] = !model_ras[flip_entry][flip_bit];
`ifdef VERILATOR
      u_ras.entry_q[flip_entry] = model_ras[flip_entry];
`else
      $deposit(u_ras.entry_q[flip_entry], model_ras[flip_entry]);
`endif
    end
    #1;

    // Drive the maintenance ports
    ubtb_request = '0;
    ras_request = '0;
    ubtb_request_valid = 1'b0;
    ras_request_valid = 1'b0;
    if (march_active && !march_done && $urandom_range(3) != 0) begin
      march_request(ubtb_request, march_step, march_row, UBTB_ENTRIES, element_done);
      march_request(ras_request, march_step, march_row, RAS_ENTRIES, element_done);
      ubtb_request_valid = 1'b1;
      ras_request_valid  = 1'b1;
      if (element_done) begin
        march_row = 0;
        march_step++;
        march_done = march_step == 6;
      end else begin
        march_row++;
      end
    end else if (!march_active && $urandom_range(99) < 6) begin
      ubtb_request = random_request(UBTB_ENTRIES);
      ras_request = random_request(RAS_ENTRIES);
      ubtb_request_valid = 1'b1;
      ras_request_valid = $urandom_range(1);
    end
    ubtb_maint = '0;
    ubtb_maint.request_valid = ubtb_request_valid;
    ubtb_maint.request = ubtb_request;
    ubtb_maint.request.forced = $urandom_range(1);
    ubtb_maint.offline.valid = offline;
    ras_maint = '0;
    ras_maint.request_valid = ras_request_valid;
    ras_maint.request = ras_request;
    ras_maint.offline.valid = offline;

    // Drive the uBTB
    lookup_valid = $urandom_range(3) != 0;
    lookup_pc = tag_pc($urandom_range(TAGS - 1));
    ubtb_write_valid = $urandom_range(2) == 0;
    ubtb_write_drop = $urandom_range(3) == 0;
    ubtb_write = '0;
    ubtb_write.invalidate = $urandom_range(7) == 0;
    ubtb_write.start_pc = tag_pc($urandom_range(TAGS - 1));
    ubtb_write.end_halfword = BLOCK_HALFWORD_WIDTH'($urandom);
    ubtb_write.history = history_shift_e'($urandom_range(4));
    ubtb_write.tagged_direction = $urandom_range(1);
    ubtb_write.next_pc = {PC_WIDTH'({$urandom, $urandom}) >> 1, 1'b0};

    // Drive the return stack
    update_valid = $urandom_range(1);
    update_drop = $urandom_range(3) == 0;
    update_push = $urandom_range(2) == 0;
    update_pop = !update_push && $urandom_range(1);
    push_address = {PC_WIDTH'({$urandom, $urandom}) >> 1, 1'b0};
    repair_valid = $urandom_range(19) == 0;
    repair = '0;
    repair.checkpoint.pointer = RAS_POINTER_WIDTH'($urandom);
    repair.checkpoint.top.valid = $urandom_range(1);
    repair.checkpoint.top.address = TARGET_WIDTH'({$urandom, $urandom});
    repair.push = $urandom_range(2) == 0;
    repair.pop = !repair.push && $urandom_range(1);
    repair.push_address = {PC_WIDTH'({$urandom, $urandom}) >> 1, 1'b0};
    #1;

    // Predict the uBTB lookup
    tag = lookup_pc[UBTB_TAG_WIDTH:1];
    hits = '0;
    tag_match = '0;
    hit_index = 0;
    hit_next = '0;
    hit_tagged = 1'b0;
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      tag_match[entry] = model_ubtb[entry].data.tag == tag;
      hits[entry] = tag_match[entry] && model_ubtb[entry].data.valid && !(^model_ubtb[entry]) &&
          !offline;
      if (hits[entry]) begin
        hit_index |= entry;
        hit_next |= model_ubtb[entry].data.next_pc;
        hit_tagged |= model_ubtb[entry].data.tagged_direction;
      end
    end
    error_clear = '0;
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      error_clear[entry] = lookup_valid && !offline && tag_match[entry] && ^model_ubtb[entry];
    end
    if (guess.hit !== (hits != '0)) begin
      fail($sformatf("uBTB hit %b, expected %b", guess.hit, hits != '0));
    end else if (guess.hit && (guess.index !== UBTB_INDEX_WIDTH'(hit_index) ||
                               guess.next_pc !== {hit_next, 1'b0} ||
                               guess.tagged_direction !== hit_tagged)) begin
      fail($sformatf("uBTB hit index %0d, expected %0d", guess.index, hit_index));
    end
    if (guess.hit && lookup_valid) hits_seen++;

    // Predict the return-stack checkpoint
    top = model_ras[model_pointer];
    top_corrupt = ^top;
    error_pointer = model_pointer;
    if (checkpoint.pointer !== model_pointer ||
        checkpoint.top.valid !== (top.data.valid && !top_corrupt && !offline) ||
        checkpoint.top.address !== top.data.address) begin
      fail($sformatf(
           "checkpoint pointer %0d valid %b, expected %0d %b",
           checkpoint.pointer,
           checkpoint.top.valid,
           model_pointer,
           top.data.valid && !top_corrupt && !offline
           ));
    end

    // Next uBTB state: the write from P3 unless dropped, the lookup's clears, then maintenance on
    // top
    next_ubtb = model_ubtb;
    next_tree = model_tree;
    store = ubtb_write_valid && !ubtb_write_drop && !ubtb_write.invalidate && !offline;
    found = 1'b0;
    target = victim(model_tree);
    for (int entry = UBTB_ENTRIES - 1; entry >= 0; entry--) begin
      if (model_ubtb[entry].data.valid &&
          model_ubtb[entry].data.tag == ubtb_write.start_pc[UBTB_TAG_WIDTH:1]) begin
        found  = 1'b1;
        target = entry;
      end
    end
    if (lookup_valid && hits != '0) next_tree = touch(next_tree, hit_index);
    if (store) next_tree = touch(next_tree, target);
    written.data.tagged_direction = ubtb_write.tagged_direction;
    written.data.valid = 1'b1;
    written.data.tag = ubtb_write.start_pc[UBTB_TAG_WIDTH:1];
    written.data.end_halfword = ubtb_write.end_halfword;
    written.data.history = ubtb_write.history;
    written.data.next_pc = ubtb_write.next_pc[PC_WIDTH-1:1];
    written.parity = ^written.data;
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      logic holder;
      holder = model_ubtb[entry].data.valid &&
          model_ubtb[entry].data.tag == ubtb_write.start_pc[UBTB_TAG_WIDTH:1];
      if (store && entry == target) begin
        next_ubtb[entry] = written;
      end else if ((ubtb_write_valid && !ubtb_write_drop && !offline && holder) ||
                   error_clear[entry]) begin
        next_ubtb[entry] = '0;
      end
    end
    if (offline && ubtb_write_valid && !ubtb_write_drop) offline_drops_seen++;

    // Next return-stack state, with the update unless dropped
    next_ras = model_ras;
    next_pointer = model_pointer;
    ras_error = update_valid && !update_drop && top_corrupt && !offline;
    if (repair_valid) begin
      if (!offline) begin
        next_ras[repair.checkpoint.pointer].data   = repair.checkpoint.top;
        next_ras[repair.checkpoint.pointer].parity = ^repair.checkpoint.top;
      end
      next_pointer = repair.checkpoint.pointer;
      if (repair.push) begin
        next_pointer = repair.checkpoint.pointer + 1'b1;
        if (!offline) begin
          next_ras[next_pointer].data.valid = 1'b1;
          next_ras[next_pointer].data.address = repair.push_address[PC_WIDTH-1:1];
          next_ras[next_pointer].parity = ^next_ras[next_pointer].data;
        end
      end else if (repair.pop) begin
        next_pointer = repair.checkpoint.pointer - 1'b1;
      end
    end else begin
      if (ras_error) next_ras[model_pointer] = '0;
      if (update_valid && !update_drop && update_push) begin
        next_pointer = model_pointer + 1'b1;
        if (!offline) begin
          next_ras[next_pointer].data.valid = 1'b1;
          next_ras[next_pointer].data.address = push_address[PC_WIDTH-1:1];
          next_ras[next_pointer].parity = ^next_ras[next_pointer].data;
        end
      end else if (update_valid && !update_drop && update_pop) begin
        next_pointer = model_pointer - 1'b1;
      end
    end

    // Maintenance: scrubs due now repair, then the request taken now
    if (ubtb_due[0].valid && ubtb_due[0].op == MAINT_SCRUB && !offline &&
        ^model_ubtb[ubtb_due[0].row[4:0]]) begin
      next_ubtb[ubtb_due[0].row[4:0]] = '0;
      scrub_repairs_seen++;
    end
    if (ras_due[0].valid && ras_due[0].op == MAINT_SCRUB && !offline &&
        ^model_ras[ras_due[0].row[4:0]]) begin
      next_ras[ras_due[0].row[4:0]] = '0;
      scrub_repairs_seen++;
    end
    ubtb_now = '{default: '0};
    ras_now  = '{default: '0};
    if (ubtb_request_valid) begin
      case (ubtb_request.op)
        MAINT_WRITE: next_ubtb[ubtb_request.row[4:0]] = {UBTB_WIDTH{ubtb_request.background}};
        MAINT_INVALIDATE: if (!offline) next_ubtb[ubtb_request.row[4:0]] = '0;
        default:
        ubtb_now = take_read(ubtb_request, 128'(model_ubtb[ubtb_request.row[4:0]]), UBTB_WIDTH);
      endcase
    end
    if (ras_request_valid) begin
      case (ras_request.op)
        MAINT_WRITE: next_ras[ras_request.row[4:0]] = {RAS_WIDTH{ras_request.background}};
        MAINT_INVALIDATE: if (!offline) next_ras[ras_request.row[4:0]] = '0;
        default: ras_now = take_read(ras_request, 128'(model_ras[ras_request.row[4:0]]), RAS_WIDTH);
      endcase
    end

    // Check the ready levels, which depend on nothing the testbench drives this cycle
    if (ubtb_report.request_ready !== 1'b1 || ras_report.request_ready !== 1'b1) begin
      fail("request_ready low");
    end
    if (ubtb_report.offline_ready !== (ubtb_offline_q && offline) ||
        ras_report.offline_ready !== (ras_offline_q && offline)) begin
      fail($sformatf(
           "offline_ready %b %b, expected %b",
           ubtb_report.offline_ready,
           ras_report.offline_ready,
           ubtb_offline_q && offline
           ));
    end

    // Clock edge
    ubtb_maint_busy = ubtb_request_valid || ubtb_due[0].valid;
    ras_maint_busy  = ras_request_valid || ras_due[0].valid;
    @(posedge clk);
    #1;
    model_ubtb = next_ubtb;
    model_tree = next_tree;
    model_ras = next_ras;
    model_pointer = next_pointer;
    ubtb_offline_q = offline;
    ras_offline_q = offline;
    ubtb_due[0] = ubtb_due[1];
    ubtb_due[1] = ubtb_now;
    ras_due[0] = ras_due[1];
    ras_due[1] = ras_now;
    ubtb_error_expected = '0;
    ubtb_error_expected.valid = error_clear != '0;
    ubtb_error_expected.detected = ERROR_UNITS'(error_clear);
    ras_error_expected = '0;
    ras_error_expected.valid = ras_error;
    ras_error_expected.detected = ras_error ? ERROR_UNITS'(1) << error_pointer : '0;

    // Compare the registered outputs and every stored entry
    if (ubtb_report.error !== ubtb_error_expected) begin
      fail($sformatf("uBTB error report %h, expected %h", ubtb_report.error, ubtb_error_expected));
    end
    if (ubtb_report.error.valid) ubtb_errors_seen++;
    if (ras_report.error !== ras_error_expected) begin
      fail($sformatf(
           "return stack error report %h, expected %h", ras_report.error, ras_error_expected));
    end
    if (ras_report.error.valid) ras_errors_seen++;
    check_response("uBTB", ubtb_report, ubtb_due[0]);
    check_response("return stack", ras_report, ras_due[0]);
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      if (u_ubtb.entry_q[entry] !== model_ubtb[entry]) begin
        fail($sformatf(
             "uBTB entry %0d is %h, expected %h", entry, u_ubtb.entry_q[entry], model_ubtb[entry]));
      end
    end
    if (u_ubtb.tree_q[UBTB_ENTRIES-1:1] !== model_tree[UBTB_ENTRIES-1:1]) begin
      fail($sformatf("uBTB tree %h, expected %h", u_ubtb.tree_q, model_tree));
    end
    for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) begin
      if (u_ras.entry_q[entry] !== model_ras[entry]) begin
        fail($sformatf(
             "return stack entry %0d is %h, expected %h",
             entry,
             u_ras.entry_q[entry],
             model_ras[entry]
             ));
      end
    end
    if (u_ras.pointer_q !== model_pointer) begin
      fail($sformatf("return stack pointer %0d, expected %0d", u_ras.pointer_q, model_pointer));
    end
    if (cycle > CYCLE_LIMIT) begin
      $display("cycle watchdog at %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    reads_seen = 0;
    mismatches_seen = 0;
    ubtb_errors_seen = 0;
    ras_errors_seen = 0;
    hits_seen = 0;
    offline_drops_seen = 0;
    scrub_repairs_seen = 0;
    offline = 1'b0;
    ubtb_maint = '0;
    ras_maint = '0;
    lookup_valid = 1'b0;
    lookup_pc = '0;
    ubtb_write_valid = 1'b0;
    ubtb_write_drop = 1'b0;
    ubtb_write = '0;
    update_valid = 1'b0;
    update_drop = 1'b0;
    update_push = 1'b0;
    update_pop = 1'b0;
    push_address = '0;
    repair_valid = 1'b0;
    repair = '0;
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) model_ubtb[entry] = '0;
    for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) model_ras[entry] = '0;
    model_tree = '0;
    model_pointer = '0;
    ubtb_due = '{default: '{default: '0}};
    ras_due = '{default: '{default: '0}};
    ubtb_offline_q = 1'b0;
    ras_offline_q = 1'b0;
    ubtb_maint_busy = 1'b0;
    ras_maint_busy = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      $display("round %0d: %0d cycles online", round, ONLINE_CYCLES);
      repeat (ONLINE_CYCLES) step_cycle(1'b0);

      // Let the last responses drain, then run a slice
      repeat (2) step_cycle(1'b0);
      $display("round %0d: March C- on both arrays while offline", round);
      offline = 1'b1;
      march_step = 0;
      march_row = 0;
      march_done = 1'b0;
      while (!march_done) step_cycle(1'b1);
      repeat (3) step_cycle(1'b1);
      offline = 1'b0;
      $display("round %0d: %0d errors so far", round, errors);
    end

    $display("reads %0d, mismatches %0d, uBTB errors %0d, return-stack errors %0d, hits %0d",
             reads_seen, mismatches_seen, ubtb_errors_seen, ras_errors_seen, hits_seen);
    $display("writes dropped offline %0d, scrub repairs %0d", offline_drops_seen,
             scrub_repairs_seen);
    if (reads_seen == 0 || mismatches_seen == 0 || ubtb_errors_seen == 0 || ras_errors_seen == 0 ||
        hits_seen == 0 || offline_drops_seen == 0 || scrub_repairs_seen == 0) begin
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
