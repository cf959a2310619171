// Top-level cases for retired BTB ways

module kh_retire_tests
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
  import kh_reg_map_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned BTB_SETS = 2 ** BTB_SET_WIDTH;
  localparam logic [BTB_WAYS-1:0] ALL_WAYS = '1;
  localparam int unsigned RETIRE_SETTLE = 200;
  localparam int unsigned RETIRED_CYCLES = 6000;
  localparam int unsigned RETIRED_MIN_UOPS = 1000;
  localparam int unsigned RETIRED_MIN_TAKEN = 100;
  localparam int unsigned RESTORE_LIMIT = 4000;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam logic [BTB_WAYS-1:0] THREE_WAYS = 4'b0111;
  localparam int unsigned INFLIGHT_ROUNDS = 40;
  localparam int unsigned INFLIGHT_RETIRED_CYCLES = 60;
  localparam int unsigned INFLIGHT_MIN_ALLOCATIONS = 100;

  typedef enum int {
    PHASE_IDLE,
    PHASE_RETIRED,
    PHASE_RESTORED,
    PHASE_DONE
  } phase_e;

  string active_test;
  phase_e phase;
  longint unsigned cycle;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name inside {"retire_all_ways", "retire_inflight"};
  endfunction

  // Port timing drawn from the seed, and no register traffic, pin toggles or faults, which could
  // start a scrub or a safe-state entry
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    apb_permille = 0;
    safe_pin_permille = 0;
    target_fault_permille = 0;
    flush_permille = $urandom_range(4, 0);
    flush_pair_permille = 0;
    evict_percent = $urandom_range(5, 0);
    l1i_max_latency = $urandom_range(6, 1);
    l1i_ready_percent = $urandom_range(100, 60);
    itlb_max_latency = $urandom_range(4, 1);
    itlb_ready_percent = $urandom_range(100, 60);
    rename_stall_percent = $urandom_range(1, 0) ? 0 : $urandom_range(30, 5);
    rename_burst_percent = $urandom_range(20, 0);
    commit_latency = $urandom_range(12, 1);
    mispredict_max_delay = $urandom_range(16, 1);
    tb.trace_length = name == "retire_inflight" ? 24000 : 16000;
    return 1;
  endfunction

  // Code shape drawn from the seed, with many taken branches and jumps
  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    load();
    tb.random_program(tb.make_mix($urandom_range(50, 20), $urandom_range(20, 10), 0, $urandom_range(85, 55)), 0,
                      4096 * $urandom_range(3, 1));
    return 1;
  endfunction

  // BTB rows by backdoor, the set's low bits naming the bank
  function automatic logic [BTB_ROW_WIDTH-1:0] btb_row(int unsigned set);
    /*verilator no_inline_task*/
    logic [BTB_SET_WIDTH-1:0] index;
    index = BTB_SET_WIDTH'(set);
    case (index[BTB_BANK_WIDTH-1:0])
      0: return tb.dut.u_bpu.u_btb.g_bank[0].u_ram.peek(index[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      1: return tb.dut.u_bpu.u_btb.g_bank[1].u_ram.peek(index[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      2: return tb.dut.u_bpu.u_btb.g_bank[2].u_ram.peek(index[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
      default: return tb.dut.u_bpu.u_btb.g_bank[3].u_ram.peek(index[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]);
    endcase
  endfunction

  function automatic btb_entry_t way_of(logic [BTB_ROW_WIDTH-1:0] row, int way);
    /*verilator no_inline_task*/
    return btb_entry_t'(row[BTB_CODE_WIDTH*way+:$bits(btb_entry_t)]);
  endfunction

  logic [BTB_ROW_WIDTH-1:0] snapshot[BTB_SETS];
  bit set_changed[BTB_SETS];
  longint unsigned snapshot_cycle;
  longint unsigned restore_cycle;
  bit restored;
  longint unsigned first_restored_write;
  int unsigned retired_changes;
  int unsigned restored_changes;
  int unsigned restored_allocations;

  function automatic void take_snapshot();
    /*verilator no_inline_task*/
    for (int unsigned set = 0; set < BTB_SETS; set++) begin
      snapshot[set] = btb_row(set);
      set_changed[set] = 0;
    end
  endfunction

  // Compare every row with the snapshot. While every way is retired no row may change. After the
  // ways come back, count the rows that training wrote and the ways that it filled.
  always @(negedge clk) begin
    if (rst_n && (phase == PHASE_RETIRED || phase == PHASE_RESTORED)) begin
      for (int unsigned set = 0; set < BTB_SETS; set++) begin
        logic [BTB_ROW_WIDTH-1:0] row;
        if (set_changed[set]) continue;
        row = btb_row(set);
        if (row === snapshot[set]) continue;
        set_changed[set] = 1;
        if (phase == PHASE_RETIRED) begin
          retired_changes++;
          for (int way = 0; way < BTB_WAYS; way++) begin
            btb_entry_t old_entry, new_entry;
            old_entry = way_of(snapshot[set], way);
            new_entry = way_of(row, way);
            if (row[BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH] !== snapshot[set][BTB_CODE_WIDTH*way+:BTB_CODE_WIDTH]
                && retired_changes <= REPORT_LIMIT)
              fail($sformatf("cycle %0d: BTB set %0d way %0d written with every way retired since cycle %0d: valid %0b tag %h cfi %0d offset %0d became valid %0b tag %h cfi %0d offset %0d",
                             cycle, set, way, snapshot_cycle, old_entry.valid, old_entry.tag, old_entry.cfi, old_entry.offset,
                             new_entry.valid, new_entry.tag, new_entry.cfi, new_entry.offset));
          end
        end else begin
          restored_changes++;
          if (restored_changes == 1) begin
            first_restored_write = cycle;
            $display("progress: cycle %0d, first BTB write after RETIRE cleared, set %0d, %0d cycles after the write",
                     cycle, set, cycle - restore_cycle);
          end
          for (int way = 0; way < BTB_WAYS; way++) begin
            btb_entry_t old_entry, new_entry;
            old_entry = way_of(snapshot[set], way);
            new_entry = way_of(row, way);
            if (new_entry.valid && (!old_entry.valid || new_entry.tag != old_entry.tag || new_entry.offset != old_entry.offset))
              restored_allocations++;
          end
        end
      end
    end
  end

  always @(posedge clk) if (active_test != "") cycle++;

  // Allocations that the BTB takes while RETIRE switches the last active way on and off. A way
  // counts as allocated when the write leaves a valid entry with another tag or offset in it.
  bit inflight_armed;
  logic [BTB_WAYS-1:0] array_mask;
  longint unsigned retired_since[BTB_WAYS];
  int unsigned inflight_rounds;
  int unsigned busy_at_retire;
  int unsigned active_allocations;
  int unsigned retired_allocations;
  int unsigned checked_writes;

  always @(negedge clk) begin
    if (rst_n && inflight_armed) begin
      logic [BTB_WAYS-1:0] mask;
      mask = tb.dut.safety_retired_ways;
      for (int way = 0; way < BTB_WAYS; way++)
        if (mask[way] && !array_mask[way]) retired_since[way] = cycle;
      // A write formed before the retirement is in the push register or in a slot
      if (mask[BTB_WAYS-1] && !array_mask[BTB_WAYS-1] &&
          (tb.dut.u_ftq.u_train.u_btb.u_btb_queue.push_valid_q === 1'b1 ||
           tb.dut.u_ftq.u_train.u_btb.u_btb_queue.occupied_count != 0))
        busy_at_retire++;
      array_mask = mask;

      if (tb.dut.u_ftq.ftq_bpu_btb_update_valid === 1'b1 && tb.dut.u_ftq.bpu_ftq_btb_update_ready === 1'b1) begin
        btb_update_t update;
        logic [BTB_ROW_WIDTH-1:0] row;
        update = tb.dut.u_ftq.ftq_bpu_btb_update;
        row = btb_row(int'(update.set));
        checked_writes++;
        for (int way = 0; way < BTB_WAYS; way++) begin
          btb_entry_t old_entry, new_entry;
          old_entry = way_of(row, way);
          new_entry = update.ways[way];
          if (!new_entry.valid || (old_entry.valid && new_entry.tag == old_entry.tag && new_entry.offset == old_entry.offset))
            continue;
          if (!mask[way]) begin
            active_allocations++;
            continue;
          end
          retired_allocations++;
          if (retired_allocations <= REPORT_LIMIT)
            $display("progress: cycle %0d: BTB write to set %0d allocates way %0d (tag %h offset %0d), retired at the array since cycle %0d",
                     cycle, update.set, way, new_entry.tag, new_entry.offset, retired_since[way]);
        end
      end
    end
  end

  // Taken transfers on the committed path between two trace positions, from the reference decoder
  function automatic int unsigned taken_between(int first, int last);
    /*verilator no_inline_task*/
    int unsigned taken = 0;
    for (int position = first; position < last && position + 1 < trace.size(); position++) begin
      logic [31:0] bits;
      uop_t decoded;
      logic [PC_WIDTH-1:0] fall_through;
      bits = bits_at(trace[position]);
      decoded = kh_ref_pkg::decode(trace[position], bits);
      fall_through = trace[position] + ((bits[1:0] == 2'b11) ? 4 : 2);
      if (!decoded.trap && decoded.cfi != CFI_NONE && trace[position + 1] != fall_through) taken++;
    end
    return taken;
  endfunction

  task automatic read_field(string register, string field, output logic [31:0] value);
    /*verilator no_inline_task*/
    logic [31:0] data;
    tb.apb.read_data(offset_of(register), data);
    value = get(data, register, field);
  endtask

  logic [31:0] retire_read;
  logic [31:0] restore_read;
  logic [31:0] bist_running;
  logic [31:0] error_status[2];
  longint unsigned uops_at_snapshot;
  longint unsigned retired_uops;
  int position_at_snapshot;
  int unsigned retired_taken;
  int unsigned retired_mispredicts;
  int unsigned mispredicts_at_snapshot;

  // Ways 0 to 2 stay retired. Way 3 takes every allocation while it is active, and RETIRE retires it
  // at random points in that traffic, so that writes formed before a retirement may still be queued.
  task automatic run_inflight();
    /*verilator no_inline_task*/
    logic [31:0] value;
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);
    do read_field("STATUS", "INIT_DONE", value); while (value == 0);
    $display("progress: init sweep done at trace position %0d", tb.backend.committed_position);

    tb.apb.write_strobe(offset_of("RETIRE"), 32'(THREE_WAYS));
    repeat (RETIRE_SETTLE) @(posedge clk);
    array_mask = tb.dut.safety_retired_ways;
    for (int way = 0; way < BTB_WAYS; way++) if (array_mask[way]) retired_since[way] = cycle;
    inflight_armed = 1;

    // Switch way 3 between active and retired
    for (int round = 0; round < INFLIGHT_ROUNDS; round++) begin
      repeat ($urandom_range(200, 100)) @(posedge clk);
      tb.apb.write_strobe(offset_of("RETIRE"), 32'(ALL_WAYS));
      repeat (INFLIGHT_RETIRED_CYCLES) @(posedge clk);
      tb.apb.write_strobe(offset_of("RETIRE"), 32'(THREE_WAYS));
      inflight_rounds++;
      if (inflight_rounds % 10 == 0)
        $display("progress: %0d rounds, %0d BTB writes checked, %0d allocations into active ways, %0d into retired ways",
                 inflight_rounds, checked_writes, active_allocations, retired_allocations);
    end
    inflight_armed = 0;
    phase = PHASE_DONE;
  endtask

  // Periodic BIST is switched off before the init sweep ends, so no slice rewrites a row. No fault is
  // injected, so no scrub is due, and the error status is read to show that none was.
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    logic [31:0] value;
    if (!is_test(name)) return;
    if (name == "retire_inflight") begin
      run_inflight();
      return;
    end
    phase = PHASE_IDLE;
    tb.apb.write_strobe(offset_of("BIST_CONTROL"), '0);

    // Wait for the init sweep
    do read_field("STATUS", "INIT_DONE", value); while (value == 0);
    $display("progress: init sweep done at trace position %0d", tb.backend.committed_position);

    // Retire every way
    tb.apb.write_strobe(offset_of("RETIRE"), 32'(ALL_WAYS));
    read_field("RETIRE", "MASK", retire_read);
    if (retire_read != 32'(ALL_WAYS)) fail($sformatf("RETIRE.MASK reads %h after writing %h", retire_read, ALL_WAYS));

    // Let trainings formed before the write drain, as review_train_retire does
    repeat (RETIRE_SETTLE) @(posedge clk);
    read_field("STATUS", "BIST_RUNNING", bist_running);
    take_snapshot();
    snapshot_cycle = cycle;
    uops_at_snapshot = committed_uops;
    position_at_snapshot = tb.backend.committed_position;
    mispredicts_at_snapshot = mispredict_count;
    phase = PHASE_RETIRED;
    $display("progress: every BTB way retired, %0d rows saved at trace position %0d", BTB_SETS,
             position_at_snapshot);

    // Fetch with every way retired
    repeat (RETIRED_CYCLES) @(posedge clk);
    retired_uops = committed_uops - uops_at_snapshot;
    retired_taken = taken_between(position_at_snapshot, tb.backend.committed_position);
    retired_mispredicts = mispredict_count - mispredicts_at_snapshot;
    $display("progress: %0d cycles with every way retired, %0d uops committed, %0d taken transfers, %0d mispredicts, %0d BTB rows changed",
             RETIRED_CYCLES, retired_uops, retired_taken, retired_mispredicts, retired_changes);
    tb.apb.read_data(offset_of("ERROR_STATUS_0"), error_status[0]);
    tb.apb.read_data(offset_of("ERROR_STATUS_1"), error_status[1]);

    // Bring every way back and wait for training to write a row
    phase = PHASE_DONE;
    take_snapshot();
    tb.apb.write_strobe(offset_of("RETIRE"), '0);
    restore_cycle = cycle;
    restored = 1;
    phase = PHASE_RESTORED;
    read_field("RETIRE", "MASK", restore_read);
    for (int unsigned wait_cycles = 0; wait_cycles < RESTORE_LIMIT && restored_allocations == 0; wait_cycles++)
      @(posedge clk);
    phase = PHASE_DONE;
    $display("progress: %0d BTB rows written and %0d ways allocated within %0d cycles of clearing RETIRE",
             restored_changes, restored_allocations, cycle - restore_cycle);
  endtask

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    if (name == "retire_inflight") begin
      require(inflight_rounds == INFLIGHT_ROUNDS,
              $sformatf("%0d rounds of RETIRE writes ran before the trace ended (%0d)", INFLIGHT_ROUNDS, inflight_rounds));
      require(retired_allocations == 0,
              $sformatf("no BTB write allocated a way that RETIRE retired at the array (%0d of %0d writes did, with a training write pending at %0d of %0d retirements of way 3)",
                        retired_allocations, checked_writes, busy_at_retire, inflight_rounds));
      require(active_allocations >= INFLIGHT_MIN_ALLOCATIONS,
              $sformatf("at least %0d allocations into way 3 while it was active (%0d)", INFLIGHT_MIN_ALLOCATIONS,
                        active_allocations));
      return;
    end
    require(phase == PHASE_DONE && restored, "both phases ran before the trace ended");
    require(retire_read == 32'(ALL_WAYS), $sformatf("RETIRE.MASK read %h after the write of %h", retire_read, ALL_WAYS));
    require(bist_running == 0, "no BIST slice was offline when the rows were saved");
    require(error_status[0] == 0 && error_status[1] == 0,
            $sformatf("no error recorded with every way retired, so no scrub was due (ERROR_STATUS_1 %h, ERROR_STATUS_0 %h)",
                      error_status[1], error_status[0]));
    require(retired_changes == 0,
            $sformatf("no BTB row changed in %0d cycles with every way retired (%0d rows did)", RETIRED_CYCLES,
                      retired_changes));
    require(retired_uops >= RETIRED_MIN_UOPS,
            $sformatf("at least %0d uops committed with every way retired (%0d)", RETIRED_MIN_UOPS, retired_uops));
    require(retired_taken >= RETIRED_MIN_TAKEN,
            $sformatf("at least %0d taken transfers committed with every way retired (%0d)", RETIRED_MIN_TAKEN,
                      retired_taken));
    require(restore_read == 0, $sformatf("RETIRE.MASK read %h after the write of 0", restore_read));
    require(restored_allocations > 0,
            $sformatf("training allocated a BTB way within %0d cycles of clearing RETIRE (%0d rows written, %0d ways allocated)",
                      RESTORE_LIMIT, restored_changes, restored_allocations));
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    if (active_test == "retire_inflight") begin
      $display("retire: %0d rounds of RETIRE %b and %b: %0d BTB writes, %0d allocations into active ways, %0d into retired ways, a training write pending at %0d retirements of way 3",
               inflight_rounds, THREE_WAYS, ALL_WAYS, checked_writes, active_allocations, retired_allocations,
               busy_at_retire);
      return;
    end
    $display("retire: %0d cycles with RETIRE %b: %0d uops, %0d taken transfers, %0d mispredicts, %0d BTB rows changed; after clearing RETIRE %0d rows written and %0d ways allocated",
             RETIRED_CYCLES, ALL_WAYS, retired_uops, retired_taken, retired_mispredicts, retired_changes,
             restored_changes, restored_allocations);
  endfunction

endmodule
