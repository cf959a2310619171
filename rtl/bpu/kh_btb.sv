// Main BTB

module kh_btb
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_ecc_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance and retirement
    input  array_maint_t  safety_btb_maint,
    output array_report_t btb_safety_report,
    input  retire_mask_t  safety_btb_retired_ways,

    // Lookup launched in P0, ways returned in P1
    input  logic                         bpu_btb_lookup_valid_p0,
    input  logic     [     PC_WIDTH-1:0] bpu_btb_lookup_pc_p0,
    input  logic                         bpu_btb_hold_p1,
    output btb_way_t [BTB_READ_WAYS-1:0] btb_bpu_ways_p1,
    output logic     [BTB_READ_SETS-1:0] btb_bpu_read_p1,
    output logic     [BTB_READ_SETS-1:0] btb_bpu_offline_p1,

    // Training write
    input  logic        bpu_btb_update_valid,
    input  btb_update_t bpu_btb_update,
    output logic        btb_bpu_update_ready
);

  localparam int unsigned LOOKUP_SETS = BTB_READ_SETS;
  localparam int unsigned ROW_BIT_WIDTH = $clog2(BTB_ROW_WIDTH);

  typedef logic [BTB_SET_WIDTH-1:0] btb_set_t;
  typedef logic [BTB_BANK_ROW_WIDTH-1:0] bank_row_t;
  typedef logic [BTB_BANK_WIDTH-1:0] bank_index_t;
  typedef logic [BTB_BANKS-1:0] bank_mask_t;
  typedef logic [BTB_TAG_WIDTH-1:0] btb_tag_t;
  typedef secded_code_t [BTB_WAYS-1:0] btb_row_t;

  // Decode the bank bits of a set
  function automatic bank_mask_t bank_of(bank_index_t set_bank);
    bank_mask_t mask;
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      mask[bank] = set_bank == BTB_BANK_WIDTH'(bank);
    end
    return mask;
  endfunction

  // Each helper takes a whole set or row and uses part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_index_t set_bank(btb_set_t set);
    return set[BTB_BANK_WIDTH-1:0];
  endfunction

  function automatic bank_row_t set_row(btb_set_t set);
    return set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH];
  endfunction

  // Test whether a row belongs to the slice under test
  function automatic logic row_offline(maint_offline_t rows, bank_index_t bank, bank_row_t row);
    return rows.valid && rows.bank == bank &&
        rows.slice == MAINT_SLICE_WIDTH'(row[BTB_BANK_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  maint_offline_t offline;
  maint_request_t request;
  retire_mask_t   retired;

  assign offline = safety_btb_maint.offline;
  assign request = safety_btb_maint.request;
  assign retired = safety_btb_retired_ways;

  // Sets and tags of the start window and the next window

  logic     [   PC_WIDTH-1:0] window_end_p0;
  btb_set_t [LOOKUP_SETS-1:0] lookup_set_p0;
  btb_tag_t [LOOKUP_SETS-1:0] lookup_tag_p0;

  assign window_end_p0 = {
    bpu_btb_lookup_pc_p0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };
  assign lookup_set_p0[0] = btb_set(bpu_btb_lookup_pc_p0, bpu_btb_lookup_pc_p0);
  assign lookup_set_p0[1] = btb_set(bpu_btb_lookup_pc_p0, window_end_p0);
  assign lookup_tag_p0[0] = btb_tag(bpu_btb_lookup_pc_p0);
  assign lookup_tag_p0[1] = btb_tag(window_end_p0);

  // Reuse buffer: the two sets of the last launched lookup, each valid on its own

  logic       [LOOKUP_SETS-1:0]                  reuse_valid_q;
  // Sets offline at the lookup or since, whose rows BIST leaves at zero
  logic       [LOOKUP_SETS-1:0]                  offline_q;
  btb_set_t   [LOOKUP_SETS-1:0]                  reuse_set_q;
  // Start half of the last lookup, reported with set A
  logic                                          lookup_half_q;
  btb_row_t   [LOOKUP_SETS-1:0]                  reuse_row_q;
  bank_mask_t [LOOKUP_SETS-1:0]                  read_bank_p1;
  btb_tag_t   [LOOKUP_SETS-1:0]                  tag_p1;
  btb_row_t   [LOOKUP_SETS-1:0]                  row_p1;

  // Find each set of the lookup in the buffer
  // The lookup valid arrives late, from the FTQ's ready and the forced training write. Every user
  // of the banks and the buffer is therefore planned twice below, for a cycle without and with a
  // launched lookup, and the valid selects one plan last.
  localparam int unsigned PLANS = 2;

  logic       [LOOKUP_SETS-1:0][LOOKUP_SETS-1:0] reuse_hit_p0;
  logic       [LOOKUP_SETS-1:0]                  reuse_p0;
  logic       [LOOKUP_SETS-1:0]                  lookup_offline_p0;
  bank_mask_t [LOOKUP_SETS-1:0]                  lookup_bank_p0;

  always_comb begin
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      for (int unsigned held = 0; held < LOOKUP_SETS; held++) begin
        reuse_hit_p0[set][held] = reuse_valid_q[held] && reuse_set_q[held] == lookup_set_p0[set];
      end
      reuse_p0[set] = |reuse_hit_p0[set];
      lookup_offline_p0[set] =
          row_offline(offline, set_bank(lookup_set_p0[set]), set_row(lookup_set_p0[set]));
      lookup_bank_p0[set] = !reuse_p0[set] && !lookup_offline_p0[set] ?
          bank_of(set_bank(lookup_set_p0[set])) : '0;
    end
  end

  // Maintenance pipeline: a read or scrub is taken in M0, checked in M1 and answered in M2

  logic        check_valid_m1;
  maint_op_e   check_op_m1;
  bank_index_t check_bank_m1;
  bank_row_t   check_row_m1;
  logic        check_background_m1;
  logic        check_drop_m1;

  logic        scrub_write_m2;
  bank_index_t scrub_bank_m2;
  bank_row_t   scrub_row_m2;
  btb_row_t    scrub_data_m2;

  // A scrub holds its bank in M1 against every user but a forced request, and writes in M2 against
  // every user. Keeping the write cycle fixed puts every response two cycles after its request,
  // so a read's response and a scrub's response never fall in one cycle.
  bank_mask_t  scrub_hold_bank;
  bank_mask_t  scrub_write_bank;

  assign scrub_hold_bank = check_valid_m1 && check_op_m1 == MAINT_SCRUB && !check_drop_m1 ? bank_of(
      check_bank_m1
  ) : '0;
  assign scrub_write_bank = scrub_write_m2 ? bank_of(scrub_bank_m2) : '0;

  // Banks of the offered request; a scrub or invalidate skips offline rows
  bank_row_t  request_row;
  logic       request_repair;
  logic       request_high;
  bank_mask_t request_bank;
  logic       update_offline;
  bank_mask_t update_bank;
  bank_mask_t update_want_bank;

  assign request_row    = request.row[BTB_BANK_ROW_WIDTH-1:0];
  assign request_repair = request.op inside {MAINT_SCRUB, MAINT_INVALIDATE};
  assign request_high   = request.forced || request_repair;

  always_comb begin
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      request_bank[bank] =
          (request.op == MAINT_INVALIDATE && request.all_banks) ||
          request.bank == MAINT_BANK_WIDTH'(bank);
      if (request_repair && row_offline(offline, BTB_BANK_WIDTH'(bank), request_row)) begin
        request_bank[bank] = 1'b0;
      end
    end
  end

  assign update_offline = row_offline(
      offline, set_bank(bpu_btb_update.set), set_row(bpu_btb_update.set)
  );
  assign update_bank = bank_of(set_bank(bpu_btb_update.set));
  assign update_want_bank = bpu_btb_update_valid && !update_offline ? update_bank : '0;

  // Encode the training write and pick the bank rows of the lookup
  // The two sets are consecutive, so they never share a bank.
  btb_row_t                    update_row;
  bank_row_t [BTB_BANKS-1:0]   bank_row_p0;
  bank_mask_t                  start_bank_p0;

  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      update_row[way] = secded_encode(secded_data_t'(bpu_btb_update.ways[way]));
    end
  end

  assign start_bank_p0 = bank_of(set_bank(lookup_set_p0[0]));

  always_comb begin
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      bank_row_p0[bank] = start_bank_p0[bank] ? set_row(lookup_set_p0[0]) :
          set_row(lookup_set_p0[1]);
    end
  end

  // Plan the bank users without and with the lookup
  // A request is taken when no user of a higher rank has its banks. The lookup reads on the banks
  // that maintenance leaves free, and the training write takes a bank that no user of a higher
  // rank takes; an offline row is dropped. The bank ports take one user each in the order scrub
  // write, request, lookup, training write.
  bank_mask_t                                plan_request_blocked [PLANS];
  logic                                      plan_request_ready   [PLANS];
  bank_mask_t                                plan_maint_bank      [PLANS];
  bank_mask_t                                plan_busy_bank       [PLANS];
  bank_mask_t [LOOKUP_SETS-1:0]              plan_read_bank       [PLANS];
  bank_mask_t                                plan_bank_read       [PLANS];
  logic                                      plan_update_ready    [PLANS];
  bank_mask_t                                plan_bank_write      [PLANS];
  logic       [  BTB_BANKS-1:0]              plan_enable          [PLANS];
  logic       [  BTB_BANKS-1:0]              plan_write_enable    [PLANS];
  bank_row_t  [  BTB_BANKS-1:0]              plan_address         [PLANS];
  btb_row_t   [  BTB_BANKS-1:0]              plan_write_data      [PLANS];

  always_comb begin
    for (int unsigned plan = 0; plan < PLANS; plan++) begin
      bank_mask_t lookup_want_bank;
      bank_mask_t maint_high_bank;
      logic       taken;
      logic       update_fire;

      lookup_want_bank = plan == 1 ? lookup_bank_p0[0] | lookup_bank_p0[1] : '0;

      plan_request_blocked[plan] = scrub_write_bank;
      if (!request.forced || request.op == MAINT_SCRUB) begin
        plan_request_blocked[plan] |= scrub_hold_bank;
      end
      if (!request_high) plan_request_blocked[plan] |= lookup_want_bank | update_want_bank;
      plan_request_ready[plan] = (request_bank & plan_request_blocked[plan]) == '0;
      taken = safety_btb_maint.request_valid && plan_request_ready[plan];
      plan_maint_bank[plan] = taken ? request_bank : '0;
      maint_high_bank = request_high ? plan_maint_bank[plan] : '0;

      plan_busy_bank[plan] = maint_high_bank | scrub_hold_bank | scrub_write_bank;
      for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
        plan_read_bank[plan][set] = plan == 1 ? lookup_bank_p0[set] & ~plan_busy_bank[plan] : '0;
      end
      plan_bank_read[plan] = plan_read_bank[plan][0] | plan_read_bank[plan][1];

      plan_update_ready[plan] = update_offline ||
          (update_bank & (plan_busy_bank[plan] | plan_bank_read[plan])) == '0;
      update_fire = bpu_btb_update_valid && plan_update_ready[plan];
      plan_bank_write[plan] = update_fire && !update_offline ? update_bank : '0;

      for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
        plan_enable[plan][bank]       = 1'b0;
        plan_write_enable[plan][bank] = 1'b0;
        plan_address[plan][bank]      = set_row(bpu_btb_update.set);
        plan_write_data[plan][bank]   = update_row;
        if (scrub_write_bank[bank]) begin
          plan_enable[plan][bank]       = 1'b1;
          plan_write_enable[plan][bank] = 1'b1;
          plan_address[plan][bank]      = scrub_row_m2;
          plan_write_data[plan][bank]   = scrub_data_m2;
        end else if (plan_maint_bank[plan][bank]) begin
          plan_enable[plan][bank] = 1'b1;
          plan_write_enable[plan][bank] = request.op inside {MAINT_WRITE, MAINT_INVALIDATE};
          plan_address[plan][bank] = request_row;
          plan_write_data[plan][bank] = request.op == MAINT_WRITE ?
              {BTB_ROW_WIDTH{request.background}} : '0;
        end else if (plan_bank_read[plan][bank]) begin
          plan_enable[plan][bank]  = 1'b1;
          plan_address[plan][bank] = bank_row_p0[bank];
        end else if (plan_bank_write[plan][bank]) begin
          plan_enable[plan][bank]       = 1'b1;
          plan_write_enable[plan][bank] = 1'b1;
        end
      end
    end
  end

  // Select the plan of the lookup. The bank masks that no logic here reads are kept for the
  // checker.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_mask_t                   maint_bank;
  bank_mask_t                   busy_bank;
  bank_mask_t                   bank_read_p0;
  bank_mask_t                   bank_write;
  /* verilator lint_on UNUSEDSIGNAL */
  bank_mask_t [LOOKUP_SETS-1:0] read_bank_p0;
  logic                         request_taken;
  logic      [BTB_BANKS-1:0]    bank_enable;
  logic      [BTB_BANKS-1:0]    bank_write_enable;
  bank_row_t [BTB_BANKS-1:0]    bank_address;
  btb_row_t  [BTB_BANKS-1:0]    bank_write_data;
  btb_row_t  [BTB_BANKS-1:0]    bank_read_data;

  assign btb_safety_report.request_ready = plan_request_ready[bpu_btb_lookup_valid_p0];
  assign btb_bpu_update_ready = plan_update_ready[bpu_btb_lookup_valid_p0];
  assign maint_bank        = plan_maint_bank[bpu_btb_lookup_valid_p0];
  assign busy_bank         = plan_busy_bank[bpu_btb_lookup_valid_p0];
  assign read_bank_p0      = plan_read_bank[bpu_btb_lookup_valid_p0];
  assign bank_read_p0      = plan_bank_read[bpu_btb_lookup_valid_p0];
  assign bank_write        = plan_bank_write[bpu_btb_lookup_valid_p0];
  assign bank_enable       = plan_enable[bpu_btb_lookup_valid_p0];
  assign bank_write_enable = plan_write_enable[bpu_btb_lookup_valid_p0];
  assign bank_address      = plan_address[bpu_btb_lookup_valid_p0];
  assign bank_write_data   = plan_write_data[bpu_btb_lookup_valid_p0];
  assign request_taken     = safety_btb_maint.request_valid && btb_safety_report.request_ready;

  for (genvar bank = 0; bank < BTB_BANKS; bank++) begin : g_bank
    kh_ram_1rw #(
        .DEPTH(BTB_BANK_ROWS),
        .WIDTH(BTB_ROW_WIDTH)
    ) u_ram (
        .clk         (clk),
        .enable      (bank_enable[bank]),
        .write_enable(bank_write_enable[bank]),
        .address     (bank_address[bank]),
        .write_data  (bank_write_data[bank]),
        .read_data   (bank_read_data[bank])
    );
  end

  // Rows of P1, from the bank read in the last cycle or from the buffer
  always_comb begin
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      row_p1[set] = reuse_row_q[set] & {BTB_ROW_WIDTH{read_bank_p1[set] == '0}};
      for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
        row_p1[set] |= bank_read_data[bank] & {BTB_ROW_WIDTH{read_bank_p1[set][bank]}};
      end
    end
  end

  // Refill the buffer, planned without and with the lookup
  // A row read from a bank is captured at the end of its read cycle, so a held P1 never needs the
  // bank again and a write to that bank can go ahead. Every bank write to a buffered set, from any
  // user, replaces the buffered row at the same edge.
  logic     [LOOKUP_SETS-1:0] plan_write_hit        [PLANS];
  logic     [LOOKUP_SETS-1:0] plan_reuse_valid_next [PLANS];
  logic     [LOOKUP_SETS-1:0] plan_offline_next     [PLANS];
  btb_row_t [LOOKUP_SETS-1:0] plan_reuse_row_next   [PLANS];
  logic     [LOOKUP_SETS-1:0] plan_reuse_row_enable [PLANS];

  always_comb begin
    for (int unsigned plan = 0; plan < PLANS; plan++) begin
      for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
        btb_set_t    next_set;
        bank_index_t bank;
        logic        set_offline;
        next_set = plan == 1 ? lookup_set_p0[set] : reuse_set_q[set];
        bank = set_bank(next_set);
        plan_write_hit[plan][set] = plan_write_enable[plan][bank] &&
            plan_address[plan][bank] == set_row(next_set);

        // Keep a set that was reused or read, and drop one that lost its bank or went offline
        set_offline = row_offline(offline, bank, set_row(next_set));
        plan_reuse_valid_next[plan][set] = plan == 1 ?
            reuse_p0[set] || plan_read_bank[plan][set] != '0 : reuse_valid_q[set];
        if (set_offline) plan_reuse_valid_next[plan][set] = 1'b0;
        plan_offline_next[plan][set] = set_offline || (plan == 0 && offline_q[set]);

        if (plan == 1) begin
          plan_reuse_row_next[plan][set]   = reuse_hit_p0[set][0] ? row_p1[0] : row_p1[1];
          plan_reuse_row_enable[plan][set] = reuse_p0[set] || plan_write_hit[plan][set];
        end else begin
          plan_reuse_row_next[plan][set]   = row_p1[set];
          plan_reuse_row_enable[plan][set] =
              read_bank_p1[set] != '0 || plan_write_hit[plan][set];
        end
        if (plan_write_hit[plan][set]) begin
          plan_reuse_row_next[plan][set] = plan_write_data[plan][bank];
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic     [LOOKUP_SETS-1:0] write_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [LOOKUP_SETS-1:0] reuse_valid_next;
  logic     [LOOKUP_SETS-1:0] offline_next;
  btb_row_t [LOOKUP_SETS-1:0] reuse_row_next;
  logic     [LOOKUP_SETS-1:0] reuse_row_enable;

  assign write_hit        = plan_write_hit[bpu_btb_lookup_valid_p0];
  assign reuse_valid_next = plan_reuse_valid_next[bpu_btb_lookup_valid_p0];
  assign offline_next     = plan_offline_next[bpu_btb_lookup_valid_p0];
  assign reuse_row_next   = plan_reuse_row_next[bpu_btb_lookup_valid_p0];
  assign reuse_row_enable = plan_reuse_row_enable[bpu_btb_lookup_valid_p0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid_q <= '0;
      offline_q     <= '0;
      reuse_set_q   <= '0;
      lookup_half_q <= 1'b0;
      read_bank_p1  <= '0;
    end else begin
      reuse_valid_q <= reuse_valid_next;
      offline_q     <= offline_next;
      if (bpu_btb_lookup_valid_p0) begin
        reuse_set_q   <= lookup_set_p0;
        lookup_half_q <= bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH-1];
      end
      read_bank_p1 <= read_bank_p0;
    end
  end

  always_ff @(posedge clk) begin
    if (bpu_btb_lookup_valid_p0) tag_p1 <= lookup_tag_p0;
  end

  for (genvar set = 0; set < LOOKUP_SETS; set++) begin : g_reuse_row
    always_ff @(posedge clk) begin
      if (reuse_row_enable[set]) reuse_row_q[set] <= reuse_row_next[set];
    end
  end

  // A set is valid in the buffer only while its P1 row is its own, read from its bank or found in
  // the buffer. A set that lost its bank or hit an offline row shows the row of another set, which
  // every way takes as a miss and kh_bpu keeps out of the training record. A held set whose row
  // goes offline is dropped too, although its row is still its own. An offline set is reported
  // apart, because BIST leaves its row at zero, so training can merge into an empty row.
  assign btb_bpu_read_p1    = reuse_valid_q;
  assign btb_bpu_offline_p1 = offline_q;

  // Tag compare on the raw entry, with the code check beside it
  logic [LOOKUP_SETS-1:0][BTB_WAYS-1:0] parity_error_p1;
  logic [LOOKUP_SETS-1:0][BTB_WAYS-1:0] syndrome_error_p1;

  always_comb begin
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        secded_code_t     code;
        btb_entry_t       entry;
        secded_syndrome_t syndrome;
        code = row_p1[set][way];
        entry = btb_entry_t'(code[SECDED_DATA_WIDTH-1:0]);
        syndrome = secded_hamming(code[SECDED_DATA_WIDTH-1:0]) ^
            code[SECDED_HAMMING_LSB+:SECDED_HAMMING_WIDTH];
        parity_error_p1[set][way] = ^code;
        syndrome_error_p1[set][way] = syndrome != '0;
        btb_bpu_ways_p1[set*BTB_WAYS+way].entry = entry;
        btb_bpu_ways_p1[set*BTB_WAYS+way].hit = reuse_valid_q[set] && !retired[way] &&
            entry.valid && entry.tag == tag_p1[set];
        btb_bpu_ways_p1[set*BTB_WAYS+way].error = reuse_valid_q[set] && !retired[way] &&
            (syndrome_error_p1[set][way] || parity_error_p1[set][way]);
      end
    end
  end

  // Report the errors of sets read from a bank, one cycle after the check
  array_error_t error_next;
  array_error_t error_q;

  always_comb begin
    error_next = '0;
    error_next.index = ERROR_INDEX_WIDTH'({lookup_half_q, reuse_set_q[0]});
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        if (read_bank_p1[set] != '0 && !retired[way]) begin
          error_next.corrected[set*BTB_WAYS+way] = parity_error_p1[set][way];
          error_next.detected[set*BTB_WAYS+way] =
              !parity_error_p1[set][way] && syndrome_error_p1[set][way];
        end
      end
    end
    error_next.valid = error_next.corrected != '0 || error_next.detected != '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      error_q <= error_next;
    end
  end

  // Register a taken read or scrub for its check
  logic check_enable_m0;

  assign check_enable_m0 = request_taken && request.op inside {MAINT_READ, MAINT_SCRUB};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_m1      <= 1'b0;
      check_op_m1         <= MAINT_READ;
      check_bank_m1       <= '0;
      check_row_m1        <= '0;
      check_background_m1 <= 1'b0;
      check_drop_m1       <= 1'b0;
    end else begin
      check_valid_m1 <= check_enable_m0;
      if (check_enable_m0) begin
        check_op_m1         <= request.op;
        check_bank_m1       <= request.bank;
        check_row_m1        <= request_row;
        check_background_m1 <= request.background;
        check_drop_m1       <= request_bank == '0;
      end
    end
  end

  // Repair the scrubbed row: correct one flipped bit, zero an uncorrectable way, keep retired ways
  btb_row_t check_row_data_m1;
  btb_row_t repaired_m1;

  assign check_row_data_m1 = bank_read_data[check_bank_m1];

  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      secded_result_t result;
      result = secded_decode(check_row_data_m1[way]);
      repaired_m1[way] = check_row_data_m1[way];
      if (!retired[way]) begin
        if (result.uncorrectable) begin
          repaired_m1[way] = '0;
        end else if (result.corrected) begin
          repaired_m1[way] = secded_encode(result.data);
        end
      end
    end
  end

  // Compare the read row with the background, retired ways left out
  logic            [BTB_ROW_WIDTH-1:0] difference_m1;
  maint_response_t                     response_next;

  always_comb begin
    difference_m1 = check_row_data_m1 ^ {BTB_ROW_WIDTH{check_background_m1}};
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      if (retired[way]) difference_m1[way*BTB_CODE_WIDTH+:BTB_CODE_WIDTH] = '0;
    end

    response_next      = '0;
    response_next.op   = check_op_m1;
    response_next.bank = check_bank_m1;
    response_next.row  = MAINT_ROW_WIDTH'(check_row_m1);
    if (check_op_m1 == MAINT_READ) begin
      response_next.mismatch = difference_m1 != '0;
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        response_next.mismatch_groups[way] =
            difference_m1[way*BTB_CODE_WIDTH+:BTB_CODE_WIDTH] != '0;
      end
      for (int bit_index = BTB_ROW_WIDTH - 1; bit_index >= 0; bit_index--) begin
        if (difference_m1[bit_index]) begin
          response_next.mismatch_bit = MAINT_BIT_WIDTH'(ROW_BIT_WIDTH'(unsigned'(bit_index)));
        end
      end
    end
  end

  // Answer in M2, where a scrub also writes
  logic            response_valid_m2;
  maint_response_t response_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_m2 <= 1'b0;
      response_m2       <= '0;
      scrub_write_m2    <= 1'b0;
      scrub_bank_m2     <= '0;
      scrub_row_m2      <= '0;
    end else begin
      response_valid_m2 <= check_valid_m1;
      scrub_write_m2    <= check_valid_m1 && check_op_m1 == MAINT_SCRUB && !check_drop_m1;
      if (check_valid_m1) begin
        response_m2   <= response_next;
        scrub_bank_m2 <= check_bank_m1;
        scrub_row_m2  <= check_row_m1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_m1 && check_op_m1 == MAINT_SCRUB) scrub_data_m2 <= repaired_m1;
  end

  // Give up the offline rows in the cycle after they go offline
  logic offline_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_ready_q <= 1'b0;
    end else begin
      offline_ready_q <= offline.valid;
    end
  end

  assign btb_safety_report.response_valid = response_valid_m2;
  assign btb_safety_report.response       = response_m2;
  assign btb_safety_report.offline_ready  = offline_ready_q && offline.valid;
  assign btb_safety_report.error          = error_q;

  // A held P1 has its rows in the buffer after the read cycle, so the hold blocks no bank. A forced
  // write needs nothing here, because kh_bpu launches no lookup in its cycle.
  logic unused_inputs;

  assign unused_inputs = ^{
    bpu_btb_hold_p1,
    bpu_btb_update.force_write,
    window_end_p0[PC_WIDTH-1],
    window_end_p0[WINDOW_OFFSET_WIDTH-1:0],
    request.row[MAINT_ROW_WIDTH-1:BTB_BANK_ROW_WIDTH]
  };

endmodule
