// Directed check of the maintenance wiring of kh_tage and kh_itc

module kh_tage_itc_check
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input  logic        clk,
    output logic        done,
    output int unsigned failures
);

  typedef tage_slot_t [BRANCH_SLOTS-1:0] tage_row_t;
  typedef bimodal_slot_t [BRANCH_SLOTS-1:0] bimodal_row_t;

  logic                                                 rst_n;
  array_maint_t    [ TAGE_ARRAYS-1:0]                   tage_maint;
  array_report_t   [ TAGE_ARRAYS-1:0]                   tage_report;
  logic                                                 lookup_valid;
  logic            [    PC_WIDTH-1:0]                   lookup_pc;
  ghist_t                                               lookup_ghist;
  logic                                                 hold_p1;
  logic                                                 advance_p1;
  bimodal_result_t [BRANCH_SLOTS-1:0]                   bimodal_p1;
  tage_direction_t [BRANCH_SLOTS-1:0]                   direction_p2;
  tage_slot_data_t [ TAGE_TABLES-1:0][BRANCH_SLOTS-1:0] slots_p2;
  logic                                                 bimodal_update_valid;
  bimodal_update_t                                      bimodal_update;
  logic                                                 bimodal_update_ready;
  logic            [ TAGE_TABLES-1:0]                   tagged_update_valid;
  tage_update_t    [ TAGE_TABLES-1:0]                   tagged_update;
  logic            [ TAGE_TABLES-1:0]                   tagged_update_ready;
  array_maint_t                                         itc_maint;
  array_report_t                                        itc_report;
  itc_result_t                                          itc_result_p2;
  logic                                                 itc_update_valid;
  itc_update_t                                          itc_update;
  logic                                                 itc_update_ready;

  kh_tage u_tage (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .safety_tage_maint            (tage_maint),
      .tage_safety_report           (tage_report),
      .bpu_tage_lookup_valid_p0     (lookup_valid),
      .bpu_tage_lookup_pc_p0        (lookup_pc),
      .bpu_tage_lookup_ghist_p0     (lookup_ghist),
      .bpu_tage_hold_p1             (hold_p1),
      .bpu_tage_advance_p1          (advance_p1),
      .tage_bpu_bimodal_p1          (bimodal_p1),
      .tage_bpu_direction_p2        (direction_p2),
      .tage_bpu_slots_p2            (slots_p2),
      .bpu_tage_bimodal_update_valid(bimodal_update_valid),
      .bpu_tage_bimodal_update      (bimodal_update),
      .tage_bpu_bimodal_update_ready(bimodal_update_ready),
      .bpu_tage_tagged_update_valid (tagged_update_valid),
      .bpu_tage_tagged_update       (tagged_update),
      .tage_bpu_tagged_update_ready (tagged_update_ready)
  );

  kh_itc u_itc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .safety_itc_maint       (itc_maint),
      .itc_safety_report      (itc_report),
      .bpu_itc_lookup_valid_p0(lookup_valid),
      .bpu_itc_lookup_pc_p0   (lookup_pc),
      .bpu_itc_lookup_ghist_p0(lookup_ghist),
      .bpu_itc_hold_p1        (hold_p1),
      .bpu_itc_advance_p1     (advance_p1),
      .itc_bpu_result_p2      (itc_result_p2),
      .bpu_itc_update_valid   (itc_update_valid),
      .bpu_itc_update         (itc_update),
      .itc_bpu_update_ready   (itc_update_ready)
  );

  task automatic fail(string message);
    failures++;
    $display("FAIL units at %0t: %s", $time, message);
  endtask

  task automatic expect_bit(string what, logic seen, logic expected);
    if (seen !== expected) fail($sformatf("%s is %b, expected %b", what, seen, expected));
  endtask

  // One cycle: inputs change after the falling edge
  task automatic next_cycle();
    @(negedge clk);
    lookup_valid = 1'b0;
    advance_p1 = 1'b0;
    hold_p1 = 1'b0;
    tage_maint = '0;
    itc_maint.request_valid = 1'b0;
    bimodal_update_valid = 1'b0;
    tagged_update_valid = '0;
    itc_update_valid = 1'b0;
    for (int unsigned array = 0; array < TAGE_ARRAYS; array++) begin
      tage_maint[array].offline = '0;
    end
  endtask

  // Launch a lookup; P1 then holds until the caller advances it
  task automatic launch(logic [PC_WIDTH-1:0] pc, ghist_t ghist);
    lookup_valid = 1'b1;
    advance_p1 = 1'b1;
    lookup_pc = pc;
    lookup_ghist = ghist;
  endtask

  function automatic maint_request_t request_of(maint_op_e op, logic forced, logic all_banks,
                                                logic background, int unsigned index);
    maint_request_t request;
    request = '0;
    request.op = op;
    request.forced = forced;
    request.all_banks = all_banks;
    request.background = background;
    request.bank = MAINT_BANK_WIDTH'(index % 2);
    request.row = MAINT_ROW_WIDTH'(index / 2);
    return request;
  endfunction

  function automatic tage_slot_t tagged_slot(logic valid, logic [TAGE_TAG_WIDTH-1:0] tag,
                                             logic [TAGE_COUNTER_WIDTH-1:0] counter);
    tage_slot_t slot;
    slot.data.valid = valid;
    slot.data.tag = tag;
    slot.data.counter = counter;
    slot.data.useful = 1'b1;
    slot.parity = ^slot.data;
    return slot;
  endfunction

  logic         [PC_WIDTH-1:0] pc;
  ghist_t                      ghist;
  int unsigned                 bimodal_index;
  int unsigned                 tagged_index;
  int unsigned                 itc_index_value;
  bimodal_row_t                bimodal_planted;
  tage_row_t                   tagged_planted;
  itc_entry_t                  itc_planted;
  itc_entry_t                  itc_other;
  int unsigned                 lowest;
  logic         [        31:0] word;

  initial begin
    done = 1'b0;
    failures = 0;
    rst_n = 1'b0;
    tage_maint = '0;
    itc_maint = '0;
    lookup_valid = 1'b0;
    lookup_pc = '0;
    lookup_ghist = '0;
    hold_p1 = 1'b0;
    advance_p1 = 1'b0;
    bimodal_update_valid = 1'b0;
    bimodal_update = '0;
    tagged_update_valid = '0;
    tagged_update = '0;
    itc_update_valid = 1'b0;
    itc_update = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Sweep every row of every array to zero with forced invalidates of all banks
    $display("progress: units, init sweep of the six arrays");
    for (int unsigned row = 0; row < BIMODAL_BANK_ROWS; row++) begin
      next_cycle();
      for (int unsigned array = 0; array < TAGE_ARRAYS; array++) begin
        tage_maint[array].request_valid = 1'b1;
        tage_maint[array].request = request_of(MAINT_INVALIDATE, 1'b1, 1'b1, 1'b0, 2 * row);
      end
      itc_maint.request_valid = 1'b1;
      itc_maint.request = request_of(MAINT_INVALIDATE, 1'b1, 1'b1, 1'b0, 2 * row);
      #1;
      for (int unsigned array = 0; array < TAGE_ARRAYS; array++) begin
        expect_bit($sformatf("sweep ready of array %0d", array), tage_report[array].request_ready,
                   1'b1);
      end
      expect_bit("sweep ready of the ITC", itc_report.request_ready, 1'b1);
    end
    next_cycle();
    for (int unsigned row = 0; row < ITC_BANK_ROWS; row++) begin
      if (u_itc.g_bank[0].u_ram.peek(row) !== '0 || u_itc.g_bank[1].u_ram.peek(row) !== '0) begin
        fail($sformatf("ITC row %0d not zero after the sweep", row));
      end
    end
    for (int unsigned row = 0; row < TAGE_BANK_ROWS; row++) begin
      if (u_tage.g_table[3].g_bank[1].u_ram.peek(row) !== '0) begin
        fail($sformatf("table 4 bank 1 row %0d not zero after the sweep", row));
      end
    end

    // A bimodal slot with a parity error shows a zero counter, not taken, and is reported
    $display("progress: units, bimodal parity error");
    pc = 40'h12_3456_7ac0;
    ghist = '0;
    for (int unsigned bit_index = 0; bit_index < GHIST_LENGTH; bit_index += 3) ghist[bit_index] = 1;
    bimodal_index = bimodal_row(pc);
    bimodal_planted[0].counter = 2'd3;
    bimodal_planted[0].parity = ^bimodal_planted[0].counter;
    bimodal_planted[1].counter = 2'd2;
    bimodal_planted[1].parity = !(^bimodal_planted[1].counter);
    if (bimodal_index % 2 == 0)
      u_tage.g_bimodal_bank[0].u_ram.poke(bimodal_index / 2, bimodal_planted);
    else u_tage.g_bimodal_bank[1].u_ram.poke(bimodal_index / 2, bimodal_planted);
    next_cycle();
    launch(pc, ghist);
    next_cycle();
    hold_p1 = 1'b1;
    #1;
    expect_bit("bimodal slot 0 taken", bimodal_p1[0].taken, 1'b1);
    expect_bit("bimodal slot 0 error", bimodal_p1[0].error, 1'b0);
    if (bimodal_p1[0].counter !== 2'd3) fail("bimodal slot 0 counter changed");
    expect_bit("bimodal slot 1 taken", bimodal_p1[1].taken, 1'b0);
    expect_bit("bimodal slot 1 error", bimodal_p1[1].error, 1'b1);
    if (bimodal_p1[1].counter !== '0) fail("bimodal slot 1 counter is not zero");
    expect_bit("bimodal report one cycle early", tage_report[0].error.valid, 1'b0);
    next_cycle();
    hold_p1 = 1'b1;
    #1;
    expect_bit("bimodal report", tage_report[0].error.valid, 1'b1);
    if (tage_report[0].error.index !== ERROR_INDEX_WIDTH'(bimodal_index) ||
        tage_report[0].error.detected !== ERROR_UNITS'(2'b10) ||
        tage_report[0].error.corrected !== '0) begin
      fail($sformatf("bimodal report %p for row %0d", tage_report[0].error, bimodal_index));
    end
    next_cycle();
    hold_p1 = 1'b1;
    #1;
    expect_bit("bimodal report in a held cycle", tage_report[0].error.valid, 1'b0);
    next_cycle();
    advance_p1 = 1'b1;
    bimodal_planted[1].parity = !bimodal_planted[1].parity;
    if (bimodal_index % 2 == 0)
      u_tage.g_bimodal_bank[0].u_ram.poke(bimodal_index / 2, bimodal_planted);
    else u_tage.g_bimodal_bank[1].u_ram.poke(bimodal_index / 2, bimodal_planted);

    // A tagged slot with a parity error misses and goes as zero into the metadata
    $display("progress: units, tagged parity error, scrub and read compare");
    tagged_index = tage_index(pc, ghist, 1);
    tagged_planted[0] = tagged_slot(1'b1, tage_tag(pc, ghist, 1), 3'd6);
    tagged_planted[1] = tagged_slot(1'b1, tage_tag(pc, ghist, 1), 3'd1);
    tagged_planted[1].data.counter[0] = !tagged_planted[1].data.counter[0];
    if (tagged_index % 2 == 0)
      u_tage.g_table[1].g_bank[0].u_ram.poke(tagged_index / 2, tagged_planted);
    else u_tage.g_table[1].g_bank[1].u_ram.poke(tagged_index / 2, tagged_planted);
    next_cycle();
    launch(pc, ghist);
    next_cycle();
    advance_p1 = 1'b1;
    #1;
    expect_bit("tagged report one cycle early", tage_report[2].error.valid, 1'b0);
    next_cycle();
    #1;
    if (slots_p2[1][0] !== tagged_planted[0].data) fail("table 2 slot 0 not as planted");
    if (slots_p2[1][1] !== '0) fail("table 2 slot 1 with a parity error is not zero");
    if (direction_p2[0].provider !== 3'd2 || direction_p2[0].taken !== 1'b1) begin
      fail($sformatf("slot 0 direction %p, expected provider 2 taken", direction_p2[0]));
    end
    if (direction_p2[1].provider !== 3'd0) fail("slot 1 hit a slot with a parity error");
    expect_bit("tagged report", tage_report[2].error.valid, 1'b1);
    if (tage_report[2].error.index !== ERROR_INDEX_WIDTH'(tagged_index) ||
        tage_report[2].error.detected !== ERROR_UNITS'(2'b10)) begin
      fail($sformatf("tagged report %p for index %0d", tage_report[2].error, tagged_index));
    end
    for (int unsigned array = 0; array < TAGE_ARRAYS; array++) begin
      if (array != 2 && tage_report[array].error.valid !== 1'b0) begin
        fail($sformatf("array %0d reports an error", array));
      end
    end

    // Scrub the row: the slot in error becomes zero, the other stays
    next_cycle();
    tage_maint[2].request_valid = 1'b1;
    tage_maint[2].request = request_of(MAINT_SCRUB, 1'b0, 1'b0, 1'b0, tagged_index);
    #1;
    expect_bit("scrub ready", tage_report[2].request_ready, 1'b1);
    next_cycle();
    #1;
    expect_bit("scrub response one cycle after", tage_report[2].response_valid, 1'b0);
    next_cycle();
    #1;
    expect_bit("scrub response", tage_report[2].response_valid, 1'b1);
    if (tage_report[2].response.op !== MAINT_SCRUB ||
        tage_report[2].response.bank !== MAINT_BANK_WIDTH'(tagged_index % 2) ||
        tage_report[2].response.row !== MAINT_ROW_WIDTH'(tagged_index / 2)) begin
      fail($sformatf("scrub response %p", tage_report[2].response));
    end
    next_cycle();
    word = (tagged_index % 2 == 0) ? u_tage.g_table[1].g_bank[0].u_ram.peek(tagged_index / 2) :
        u_tage.g_table[1].g_bank[1].u_ram.peek(tagged_index / 2);
    if (word !== {16'h0000, tagged_planted[0]}) begin
      fail($sformatf("scrubbed row %h, expected %h", word, {16'h0000, tagged_planted[0]}));
    end

    // Read the row against zero: the lowest mismatching bit comes two cycles later
    lowest = 0;
    for (int bit_index = 31; bit_index >= 0; bit_index--) if (word[bit_index]) lowest = bit_index;
    tage_maint[2].request_valid = 1'b1;
    tage_maint[2].request = request_of(MAINT_READ, 1'b0, 1'b0, 1'b0, tagged_index);
    #1;
    expect_bit("read ready", tage_report[2].request_ready, 1'b1);
    next_cycle();
    next_cycle();
    #1;
    expect_bit("read response", tage_report[2].response_valid, 1'b1);
    if (tage_report[2].response.op !== MAINT_READ || !tage_report[2].response.mismatch ||
        tage_report[2].response.mismatch_bit !== MAINT_BIT_WIDTH'(lowest) ||
        tage_report[2].response.mismatch_groups !== MAINT_GROUPS'(1)) begin
      fail($sformatf("read response %p, expected bit %0d", tage_report[2].response, lowest));
    end

    // A lookup that loses its bank to a scrub reads as the static direction with no report
    $display("progress: units, lookup losing its bank");
    next_cycle();
    launch(pc, ghist);
    tage_maint[0].request_valid = 1'b1;
    tage_maint[0].request = request_of(MAINT_SCRUB, 1'b0, 1'b0, 1'b0, bimodal_index ^ 2);
    #1;
    expect_bit("scrub ready beside a lookup", tage_report[0].request_ready, 1'b1);
    next_cycle();
    hold_p1 = 1'b1;
    #1;
    if (bimodal_p1[0] !== '0 || bimodal_p1[1] !== '0) begin
      fail($sformatf("lost bimodal lookup reads %p", bimodal_p1));
    end
    next_cycle();
    advance_p1 = 1'b1;
    #1;
    expect_bit("report of a lost lookup", tage_report[0].error.valid, 1'b0);

    // ITC: a parity error misses and is reported; a scrub clears the entry
    $display("progress: units, ITC parity error, kept copy and offline rows");
    itc_index_value = itc_index(pc, ghist);
    itc_planted.data.valid = 1'b1;
    itc_planted.data.tag = itc_tag(pc);
    itc_planted.data.target = TARGET_WIDTH'(39'h12_3456_789a);
    itc_planted.parity = ^itc_planted.data;
    itc_other = itc_planted;
    itc_other.parity = !itc_other.parity;
    if (itc_index_value % 2 == 0) u_itc.g_bank[0].u_ram.poke(itc_index_value / 2, itc_other);
    else u_itc.g_bank[1].u_ram.poke(itc_index_value / 2, itc_other);
    next_cycle();
    launch(pc, ghist);
    next_cycle();
    advance_p1 = 1'b1;
    next_cycle();
    #1;
    expect_bit("ITC hit on a parity error", itc_result_p2.hit, 1'b0);
    expect_bit("ITC report", itc_report.error.valid, 1'b1);
    if (itc_report.error.index !== ERROR_INDEX_WIDTH'(itc_index_value) ||
        itc_report.error.detected !== ERROR_UNITS'(1)) begin
      fail($sformatf("ITC report %p for index %0d", itc_report.error, itc_index_value));
    end

    // Plant a good entry, hold P1 on it and write the held bank
    if (itc_index_value % 2 == 0) u_itc.g_bank[0].u_ram.poke(itc_index_value / 2, itc_planted);
    else u_itc.g_bank[1].u_ram.poke(itc_index_value / 2, itc_planted);
    next_cycle();
    launch(pc, ghist);
    next_cycle();
    hold_p1 = 1'b1;
    itc_update_valid = 1'b1;
    itc_update.index = ITC_INDEX_WIDTH'(itc_index_value ^ 2);
    itc_update.data = itc_planted.data;
    #1;
    expect_bit("ITC write to the held bank", itc_update_ready, 1'b1);
    next_cycle();
    hold_p1 = 1'b1;
    next_cycle();
    advance_p1 = 1'b1;
    next_cycle();
    #1;
    expect_bit("ITC hit after a write beside the held row", itc_result_p2.hit, 1'b1);
    if (itc_result_p2.target !== {itc_planted.data.target, 1'b0}) fail("ITC target differs");

    // An invalidate of the held row updates the kept copy, so P1 then misses
    next_cycle();
    launch(pc, ghist);
    next_cycle();
    hold_p1 = 1'b1;
    itc_maint.request_valid = 1'b1;
    itc_maint.request = request_of(MAINT_INVALIDATE, 1'b0, 1'b0, 1'b0, itc_index_value);
    #1;
    expect_bit("invalidate ready during a hold", itc_report.request_ready, 1'b1);
    next_cycle();
    hold_p1 = 1'b1;
    next_cycle();
    advance_p1 = 1'b1;
    next_cycle();
    #1;
    expect_bit("ITC hit after the held row was invalidated", itc_result_p2.hit, 1'b0);

    // Offline rows: the lookup misses without a report and a training write is dropped
    if (itc_index_value % 2 == 0) u_itc.g_bank[0].u_ram.poke(itc_index_value / 2, itc_other);
    else u_itc.g_bank[1].u_ram.poke(itc_index_value / 2, itc_other);
    next_cycle();
    itc_maint.offline.valid = 1'b1;
    itc_maint.offline.bank  = MAINT_BANK_WIDTH'(itc_index_value % 2);
    itc_maint.offline.slice = MAINT_SLICE_WIDTH'(itc_index_value / 2 / MAINT_SLICE_ROWS);
    #1;
    expect_bit("offline_ready in the first cycle", itc_report.offline_ready, 1'b0);
    next_cycle();
    #1;
    expect_bit("offline_ready in the second cycle", itc_report.offline_ready, 1'b1);
    launch(pc, ghist);
    itc_update_valid = 1'b1;
    itc_update.index = ITC_INDEX_WIDTH'(itc_index_value);
    itc_update.data  = itc_planted.data;
    #1;
    expect_bit("training write to an offline row", itc_update_ready, 1'b1);
    next_cycle();
    advance_p1 = 1'b1;
    next_cycle();
    #1;
    expect_bit("ITC hit on an offline row", itc_result_p2.hit, 1'b0);
    expect_bit("ITC report on an offline row", itc_report.error.valid, 1'b0);
    word = (itc_index_value % 2 == 0) ? 32'(u_itc.g_bank[0].u_ram.peek(itc_index_value / 2)) :
        32'(u_itc.g_bank[1].u_ram.peek(itc_index_value / 2));
    if (word !== 32'(itc_other)) fail("a dropped training write changed an offline row");

    next_cycle();
    itc_maint.offline = '0;
    next_cycle();
    $display("progress: units done with %0d failures", failures);
    done = 1'b1;
  end

endmodule
