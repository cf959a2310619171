// Prediction package functions

module tb;
  import kh_pkg::*;
  import kh_bpu_pkg::*;

  localparam int unsigned TRIALS = 20000;
  localparam int unsigned REPORT_LIMIT = 5;

  int unsigned checks;
  int unsigned failures;
  int unsigned cases[string];
  int unsigned differences[string];

  function automatic void fail(string message);
    failures++;
    $error("test failure: %s", message);
  endfunction

  // Count one case of a check, and print the first differences with their stimulus
  function automatic void compare(string name, bit same, string detail);
    checks++;
    cases[name]++;
    if (same) return;
    differences[name]++;
    if (differences[name] <= REPORT_LIMIT) $display("difference: %s: %s", name, detail);
  endfunction

  function automatic logic [PC_WIDTH-1:0] random_pc();
    return PC_WIDTH'({$urandom, $urandom}) & ~PC_WIDTH'(1);
  endfunction

  function automatic ghist_t random_history();
    ghist_t history;
    for (int unsigned word = 0; word < (GHIST_LENGTH + 31) / 32; word++) begin
      for (int unsigned position = word * 32; position < word * 32 + 32 && position < GHIST_LENGTH; position++)
        history[position] = 1'($urandom_range(1, 0));
    end
    return history;
  endfunction

  function automatic void compare_set(string name, logic [PC_WIDTH-1:0] start_pc, logic [PC_WIDTH-1:0] pc);
    logic [BTB_SET_WIDTH-1:0] seen;
    logic [BTB_SET_WIDTH-1:0] expected;
    seen = btb_set(start_pc, pc);
    expected = kh_ref_pkg::reference_btb_set(start_pc, pc);
    compare(name, seen === expected,
            $sformatf("start_pc %h pc %h: expected %h, seen %h", start_pc, pc, expected, seen));
  endfunction

  // BTB sets of the start window, the next window and any other window
  task automatic check_btb_sets();
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      logic [PC_WIDTH-1:0] start_pc;
      logic [PC_WIDTH-1:0] window;
      logic [PC_WIDTH-1:0] pc;
      logic [PC_WIDTH-1:0] distance;
      start_pc = random_pc();
      window = window_base(start_pc);
      compare_set("btb_set, pc in the start window", start_pc,
                  window + PC_WIDTH'(2 * $urandom_range(WINDOW_HALFWORDS - 1, 0)));
      compare_set("btb_set, pc in the next window", start_pc,
                  window + PC_WIDTH'(WINDOW_BYTES + 2 * $urandom_range(WINDOW_HALFWORDS - 1, 0)));

      // Pick a window other than these two, near or far
      do begin
        distance = $urandom_range(1, 0) != 0 ? PC_WIDTH'(WINDOW_BYTES * $urandom_range(2048, 0)) : random_pc();
        distance = window_base(distance);
      end while (distance == 0 || distance == PC_WIDTH'(WINDOW_BYTES));
      pc = window + distance + PC_WIDTH'(2 * $urandom_range(WINDOW_HALFWORDS - 1, 0));
      compare_set("btb_set, pc in another window", start_pc, pc);
    end

    for (int unsigned set = 0; set < BTB_SETS; set++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        logic [BTB_SET_WIDTH-1:0] seen;
        logic [BTB_SET_WIDTH-1:0] expected;
        seen = btb_next_set(BTB_SET_WIDTH'(set), half[0]);
        expected = kh_ref_pkg::reference_btb_next_set(BTB_SET_WIDTH'(set), half[0]);
        compare("btb_next_set", seen === expected,
                $sformatf("set A %h, start half %0d: expected %h, seen %h", set, half, expected, seen));
      end
    end
  endtask

  // BTB tags of random PCs and of every single bit
  task automatic check_btb_tags();
    for (int unsigned trial = 0; trial < TRIALS + PC_WIDTH; trial++) begin
      logic [PC_WIDTH-1:0] pc;
      logic [BTB_TAG_WIDTH-1:0] seen;
      logic [BTB_TAG_WIDTH-1:0] expected;
      pc = trial < PC_WIDTH ? PC_WIDTH'(1) << trial : random_pc();
      seen = btb_tag(pc);
      expected = kh_ref_pkg::reference_btb_tag(pc);
      compare("btb_tag", seen === expected, $sformatf("pc %h: expected %h, seen %h", pc, expected, seen));
    end
  endtask

  // Even parity of every array's entry
  task automatic check_parity();
    for (int unsigned value = 0; value < 4; value++) begin
      bimodal_counter_t counter;
      counter = BIMODAL_COUNTER_WIDTH'(value);
      compare("bimodal_parity", bimodal_parity(counter) === kh_ref_pkg::even_parity(counter),
              $sformatf("counter %0d", counter));
    end
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      tage_slot_data_t slot;
      itc_data_t itc;
      ubtb_data_t ubtb;
      ras_data_t ras;
      slot = tage_slot_data_t'($urandom);
      itc = itc_data_t'({$urandom, $urandom});
      ubtb = ubtb_data_t'({$urandom, $urandom, $urandom});
      ras = ras_data_t'({$urandom, $urandom});
      compare("tage_parity", tage_parity(slot) === kh_ref_pkg::even_parity(slot), $sformatf("slot %h", slot));
      compare("itc_parity", itc_parity(itc) === kh_ref_pkg::even_parity(itc), $sformatf("entry %h", itc));
      compare("ubtb_parity", ubtb_parity(ubtb) === kh_ref_pkg::even_parity(ubtb), $sformatf("entry %h", ubtb));
      compare("ras_parity", ras_parity(ras) === kh_ref_pkg::even_parity(ras), $sformatf("entry %h", ras));
    end
  endtask

  // Direction and ITC hashes. The prediction document gives only the bank bit of the bimodal row and
  // the history length of each table, beyond which no history bit may change a row or a tag.
  task automatic check_hash_properties();
    for (int unsigned table_number = 1; table_number <= TAGE_TABLES; table_number++) begin
      compare("tage_history_length",
              tage_history_length(table_number - 1) == kh_ref_pkg::tagged_history_length(table_number),
              $sformatf("table %0d: expected %0d, seen %0d", table_number,
                        kh_ref_pkg::tagged_history_length(table_number), tage_history_length(table_number - 1)));
    end
    for (int unsigned trial = 0; trial < TRIALS; trial++) begin
      logic [PC_WIDTH-1:0] pc;
      logic [BIMODAL_ROW_WIDTH-1:0] row;
      ghist_t history;
      ghist_t changed;
      int unsigned position;
      pc = random_pc();
      history = random_history();
      row = bimodal_row(pc);
      compare("bimodal_row bit 0", row[0] === pc[5], $sformatf("pc %h, row %h", pc, row));
      for (int unsigned table_number = 1; table_number <= TAGE_TABLES; table_number++) begin
        int unsigned length = kh_ref_pkg::tagged_history_length(table_number);
        if (length >= GHIST_LENGTH) continue;
        position = $urandom_range(GHIST_LENGTH - 1, length);
        changed = history;
        changed[position] = !changed[position];
        compare("tage_index beyond the history length",
                tage_index(pc, history, table_number - 1) === tage_index(pc, changed, table_number - 1),
                $sformatf("table %0d, pc %h, history bit %0d", table_number, pc, position));
        compare("tage_tag beyond the history length",
                tage_tag(pc, history, table_number - 1) === tage_tag(pc, changed, table_number - 1),
                $sformatf("table %0d, pc %h, history bit %0d", table_number, pc, position));
      end
      position = $urandom_range(GHIST_LENGTH - 1, ITC_HISTORY_LENGTH);
      changed = history;
      changed[position] = !changed[position];
      compare("itc_index beyond the history length", itc_index(pc, history) === itc_index(pc, changed),
              $sformatf("pc %h, history bit %0d", pc, position));
    end
  endtask

  initial begin
    checks = 0;
    failures = 0;

    $display("progress: BTB sets");
    check_btb_sets();
    $display("progress: BTB tags");
    check_btb_tags();
    $display("progress: parity");
    check_parity();
    $display("progress: direction and ITC hash properties");
    check_hash_properties();

    // Report each check, and fail once for each check with a difference
    foreach (cases[name]) begin
      automatic int unsigned count = differences.exists(name) ? differences[name] : 0;
      $display("check: %s: %0d cases, %0d differ", name, cases[name], count);
      if (count != 0) fail($sformatf("%s differs from the reference", name));
    end
    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
