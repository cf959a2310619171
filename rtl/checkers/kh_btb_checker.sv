// Main BTB checker

module kh_btb_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_ecc_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input array_maint_t  safety_btb_maint,
    input array_report_t btb_safety_report,
    input retire_mask_t  safety_btb_retired_ways,

    input logic                         bpu_btb_lookup_valid_p0,
    input logic     [     PC_WIDTH-1:0] bpu_btb_lookup_pc_p0,
    input logic                         bpu_btb_hold_p1,
    input btb_way_t [BTB_READ_WAYS-1:0] btb_bpu_ways_p1,
    input logic     [BTB_READ_SETS-1:0] btb_bpu_read_p1,
    input logic     [BTB_READ_SETS-1:0] btb_bpu_offline_p1,

    input logic        bpu_btb_update_valid,
    input btb_update_t bpu_btb_update,
    input logic        btb_bpu_update_ready,

    // Internal state
    input logic [          1:0]                         reuse_valid_q,
    input logic [          1:0][     BTB_SET_WIDTH-1:0] reuse_set_q,
    input logic                                        lookup_half_q,
    input logic [          1:0][     BTB_SET_WIDTH-1:0] lookup_set_p0,
    input logic [          1:0]                         reuse_p0,
    input logic [          1:0][         BTB_BANKS-1:0] read_bank_p1,
    input logic [BTB_BANKS-1:0]                         bank_read_p0,
    input logic [BTB_BANKS-1:0]                         bank_write,
    input logic [BTB_BANKS-1:0]                         bank_enable,
    input logic [BTB_BANKS-1:0]                         bank_write_enable,
    input logic [BTB_BANKS-1:0][BTB_BANK_ROW_WIDTH-1:0] bank_address,
    input logic [BTB_BANKS-1:0][     BTB_ROW_WIDTH-1:0] bank_write_data,
    input logic [BTB_BANKS-1:0][     BTB_ROW_WIDTH-1:0] bank_read_data,
    input logic [BTB_BANKS-1:0]                         maint_bank,
    input logic [BTB_BANKS-1:0]                         busy_bank,
    input logic [BTB_BANKS-1:0]                         scrub_write_bank,
    input logic [          1:0]                         write_hit,
    input logic                                         update_offline
);

  // The entry must fill the data bits of the code exactly
  if ($bits(btb_entry_t) != SECDED_DATA_WIDTH) begin : g_entry_width
    $error(
        "btb_entry_t is %0d bits, the SECDED code carries %0d",
        $bits(
            btb_entry_t
        ),
        SECDED_DATA_WIDTH
    );
  end

  logic                               update_taken;
  logic                               update_bank_busy;
  logic           [BTB_SET_WIDTH-1:0] next_set;
  logic                               request_taken;
  maint_offline_t                     offline;

  assign offline = safety_btb_maint.offline;
  assign update_taken = bpu_btb_update_valid && btb_bpu_update_ready;
  assign update_bank_busy = busy_bank[bpu_btb_update.set[BTB_BANK_WIDTH-1:0]];
  assign next_set = btb_next_set(reuse_set_q[0], lookup_half_q);
  assign request_taken = safety_btb_maint.request_valid && btb_safety_report.request_ready;

  // The rows are an argument, so that an assertion samples them with the other operands
  function automatic logic row_offline(maint_offline_t rows, logic [BTB_BANK_WIDTH-1:0] bank,
                                       logic [BTB_BANK_ROW_WIDTH-1:0] row);
    return rows.valid && rows.bank == bank &&
        rows.slice == MAINT_SLICE_WIDTH'(row[BTB_BANK_ROW_WIDTH-1:MAINT_SLICE_ROW_WIDTH]);
  endfunction

  // Known values after reset
  a_ways_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        btb_bpu_ways_p1[0].hit,
        btb_bpu_ways_p1[1].hit,
        btb_bpu_ways_p1[2].hit,
        btb_bpu_ways_p1[3].hit,
        btb_bpu_ways_p1[4].hit,
        btb_bpu_ways_p1[5].hit,
        btb_bpu_ways_p1[6].hit,
        btb_bpu_ways_p1[7].hit
      }
  ));

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_btb_update_valid |-> !$isunknown(
      btb_bpu_update_ready
  ));

  a_request_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    safety_btb_maint.request_valid |-> !$isunknown(
      btb_safety_report.request_ready
  ));

  a_report_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        btb_safety_report.response_valid,
        btb_safety_report.error.valid,
        btb_safety_report.offline_ready
      }
  ));

  a_bank_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bank_read_p0, bank_write, bank_enable, bank_write_enable}
  ));

  a_no_hit_in_reset :
  assert property (@(posedge clk) !rst_n |-> reuse_valid_q == '0 && read_bank_p1 == '0);

  // Training handshake
  // The wait count may set force_write while the write waits, so only the row must hold
  a_update_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_update_valid && !btb_bpu_update_ready |=>
      bpu_btb_update_valid && $stable(
      bpu_btb_update.set
  ) && $stable(
      bpu_btb_update.ways
  ));

  // A forced write waits only for maintenance on its bank
  a_forced_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_update_valid && bpu_btb_update.force_write && !update_bank_busy |->
      btb_bpu_update_ready);

  a_ready_without_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bpu_btb_lookup_valid_p0 && !update_bank_busy |-> btb_bpu_update_ready);

  a_write_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_write == (update_taken && !update_offline ?
                   (BTB_BANKS'(1) << bpu_btb_update.set[BTB_BANK_WIDTH-1:0]) : '0));

  // Port use: one user per bank
  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_read_p0 & bank_write) == '0);

  a_maint_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (maint_bank & (bank_read_p0 | bank_write | scrub_write_bank)) == '0);

  a_lookup_not_on_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bank_read_p0 & busy_bank) == '0 && (bank_write & busy_bank) == '0);

  a_read_only_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_read_p0 != '0 |-> bpu_btb_lookup_valid_p0);

  a_lookup_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n) bpu_btb_lookup_valid_p0 |-> $countones(
      bank_read_p0
  ) <= 2 - $countones(
      reuse_p0
  ));

  a_no_read_when_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_hold_p1 |-> !bpu_btb_lookup_valid_p0);

  // Offline rows: no lookup read and no training write reaches them
  for (genvar bank = 0; bank < BTB_BANKS; bank++) begin : g_offline
    a_no_lookup_offline :
    assert property (@(posedge clk) disable iff (!rst_n) bank_read_p0[bank] |-> !row_offline(
        offline,
        BTB_BANK_WIDTH'(bank), bank_address[bank]
    ));

    a_no_training_offline :
    assert property (@(posedge clk) disable iff (!rst_n) bank_write[bank] |-> !row_offline(
        offline,
        BTB_BANK_WIDTH'(bank), bank_address[bank]
    ));
  end

  a_offline_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    offline.valid |=> btb_safety_report.offline_ready == offline.valid);

  a_offline_ready_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    !offline.valid |-> !btb_safety_report.offline_ready);

  // Responses: a read and a scrub answer two cycles after they are taken, nothing else answers
  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n)
    request_taken && safety_btb_maint.request.op inside {MAINT_READ, MAINT_SCRUB} |-> ##2
      btb_safety_report.response_valid &&
      btb_safety_report.response.op == $past(
      safety_btb_maint.request.op, 2
  ) && btb_safety_report.response.bank == $past(
      safety_btb_maint.request.bank, 2
  ));

  a_response_only_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n) btb_safety_report.response_valid |-> $past(
      request_taken, 2
  ) && $past(
      safety_btb_maint.request.op, 2
  ) inside {MAINT_READ, MAINT_SCRUB});

  // Retired ways never hit, never report and never compare
  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_retired
    a_retired_silent :
    assert property (@(posedge clk) disable iff (!rst_n)
      safety_btb_retired_ways[way] |->
        !btb_bpu_ways_p1[way].hit && !btb_bpu_ways_p1[way].error &&
        !btb_bpu_ways_p1[BTB_WAYS+way].hit && !btb_bpu_ways_p1[BTB_WAYS+way].error);

    a_retired_not_reported :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        safety_btb_retired_ways[way]
    ) |-> !btb_safety_report.error.corrected[way] && !btb_safety_report.error.detected[way] &&
        !btb_safety_report.error.corrected[BTB_WAYS+way] &&
        !btb_safety_report.error.detected[BTB_WAYS+way]);
  end

  // Set reuse: a buffered set is never read, and the buffer holds the last lookup's two sets
  a_reuse_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_lookup_valid_p0 |->
      reuse_p0 == {(reuse_valid_q[0] && lookup_set_p0[1] == reuse_set_q[0]) ||
                   (reuse_valid_q[1] && lookup_set_p0[1] == reuse_set_q[1]),
                   (reuse_valid_q[0] && lookup_set_p0[0] == reuse_set_q[0]) ||
                   (reuse_valid_q[1] && lookup_set_p0[0] == reuse_set_q[1])});

  a_lookup_set_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_set_p0[1] == btb_next_set(lookup_set_p0[0], bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH-1]));

  // Set A is the start window's set with the start half added to its top bit
  a_lookup_set_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_set_p0[0][BTB_SET_LOW_WIDTH-1:0] ==
    bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH+:BTB_SET_LOW_WIDTH] &&
    BTB_START_WIDTH'(lookup_set_p0[0][BTB_SET_WIDTH-1-:BTB_START_WIDTH] -
                     bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH-1-:BTB_START_WIDTH]) ==
    bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH+BTB_SET_LOW_WIDTH+:BTB_START_WIDTH]);

  a_buffer_is_last_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_lookup_valid_p0 |=> reuse_set_q == $past(
      lookup_set_p0
  ));

  a_buffer_set_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    reuse_valid_q != '0 |-> reuse_set_q[1] == next_set);

  a_read_bank_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !bpu_btb_lookup_valid_p0 |=> read_bank_p1 == '0);

  a_read_bank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      read_bank_p1[0]
  ) && $onehot0(
      read_bank_p1[1]
  ) && (read_bank_p1[0] & read_bank_p1[1]) == '0);

  // A held P1 keeps its ways unless a write replaces one of its sets, its rows go offline or the
  // retired ways change
  a_held_ways_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_hold_p1 && write_hit == '0 && !offline.valid |=>
      $stable(
      safety_btb_retired_ways
  ) |-> $stable(
      btb_bpu_ways_p1
  ));


  // Model of the read sets, kept from the bank ports, the maintenance port and the lookup PC
  typedef logic [BTB_SET_WIDTH-1:0] model_set_t;
  typedef logic [BTB_ROW_WIDTH-1:0] model_row_t;

  function automatic logic [BTB_BANK_WIDTH-1:0] bank_of_set(model_set_t set);
    return set[BTB_BANK_WIDTH-1:0];
  endfunction

  function automatic logic [BTB_BANK_ROW_WIDTH-1:0] row_of_set(model_set_t set);
    return set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH];
  endfunction

  model_set_t [BTB_READ_SETS-1:0] launch_set;
  logic       [    BTB_BANKS-1:0] maint_reads_bank;
  logic       [BTB_READ_SETS-1:0] launch_read;
  logic       [BTB_READ_SETS-1:0] launch_served;
  model_set_t [BTB_READ_SETS-1:0] model_set;
  logic       [BTB_READ_SETS-1:0] model_valid;
  model_row_t [BTB_READ_SETS-1:0] model_row;
  logic       [BTB_READ_SETS-1:0] model_pending;
  model_row_t [BTB_READ_SETS-1:0] model_visible;
  model_set_t [BTB_READ_SETS-1:0] model_set_next;
  logic       [BTB_READ_SETS-1:0] model_valid_next;
  model_row_t [BTB_READ_SETS-1:0] model_row_next;
  logic       [BTB_READ_SETS-1:0] model_pending_next;
  logic       [BTB_READ_SETS-1:0] model_offline;
  logic       [BTB_READ_SETS-1:0] model_offline_next;

  assign launch_set[0] = btb_set(bpu_btb_lookup_pc_p0, bpu_btb_lookup_pc_p0);
  assign launch_set[1] = btb_next_set(launch_set[0], bpu_btb_lookup_pc_p0[WINDOW_OFFSET_WIDTH-1]);

  // A maintenance read or scrub that is taken owns the port of its bank, even at the lookup's row.
  // A scrub of an offline row is taken without a read.
  always_comb begin
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      maint_reads_bank[bank] = request_taken &&
          safety_btb_maint.request.op inside {MAINT_READ, MAINT_SCRUB} &&
          safety_btb_maint.request.bank == MAINT_BANK_WIDTH'(bank) &&
          !(safety_btb_maint.request.op == MAINT_SCRUB && row_offline(
          offline,
          BTB_BANK_WIDTH'(bank),
          safety_btb_maint.request.row[BTB_BANK_ROW_WIDTH-1:0]
      ));
    end
  end

  // Row that P1 shows for each buffered set: the bank's read data in the cycle after the read,
  // the kept row after that
  always_comb begin
    for (int unsigned set = 0; set < BTB_READ_SETS; set++) begin
      model_visible[set] = model_pending[set] ? bank_read_data[bank_of_set(model_set[set])] :
          model_row[set];
    end
  end

  // Find how each launched set gets its row: its own bank read, or a held set that P1 shows
  // with its own row
  always_comb begin
    for (int unsigned set = 0; set < BTB_READ_SETS; set++) begin
      logic [BTB_BANK_WIDTH-1:0] bank;
      bank = bank_of_set(launch_set[set]);
      launch_read[set] = bpu_btb_lookup_valid_p0 && bank_enable[bank] &&
          !bank_write_enable[bank] && !maint_reads_bank[bank] &&
          bank_address[bank] == row_of_set(launch_set[set]);
      launch_served[set] = 1'b0;
      for (int unsigned held = 0; held < BTB_READ_SETS; held++) begin
        if (model_valid[held] && model_set[held] == launch_set[set]) launch_served[set] = 1'b1;
      end
    end
  end

  // Step the model: a launch replaces both sets, an offline row drops its set, and a bank write to
  // a kept set replaces its row
  always_comb begin
    for (int unsigned set = 0; set < BTB_READ_SETS; set++) begin
      logic [BTB_BANK_WIDTH-1:0] bank;
      model_set_next[set]     = model_set[set];
      model_valid_next[set]   = model_valid[set];
      model_row_next[set]     = model_visible[set];
      model_pending_next[set] = 1'b0;
      model_offline_next[set] = model_offline[set] && !bpu_btb_lookup_valid_p0;
      if (bpu_btb_lookup_valid_p0) begin
        model_set_next[set]   = launch_set[set];
        model_valid_next[set] = launch_read[set] || launch_served[set];
        model_row_next[set]   = model_row[set];
        if (launch_read[set]) begin
          model_pending_next[set] = 1'b1;
        end else begin
          for (int unsigned held = 0; held < BTB_READ_SETS; held++) begin
            if (model_valid[held] && model_set[held] == launch_set[set]) begin
              model_row_next[set] = model_visible[held];
            end
          end
        end
      end
      bank = bank_of_set(model_set_next[set]);
      if (row_offline(offline, bank, row_of_set(model_set_next[set]))) begin
        model_valid_next[set]   = 1'b0;
        model_offline_next[set] = 1'b1;
      end
      if (bank_enable[bank] && bank_write_enable[bank] &&
          bank_address[bank] == row_of_set(model_set_next[set])) begin
        model_row_next[set]     = bank_write_data[bank];
        model_pending_next[set] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid   <= '0;
      model_pending <= '0;
      model_offline <= '0;
      model_set     <= '0;
    end else begin
      model_valid   <= model_valid_next;
      model_pending <= model_pending_next;
      model_offline <= model_offline_next;
      model_set     <= model_set_next;
    end
  end

  always_ff @(posedge clk) begin
    model_row <= model_row_next;
  end

  // Compare the entries of P1 with the model's row of each set
  logic [BTB_READ_SETS-1:0] model_row_matches;
  logic [BTB_READ_SETS-1:0] unread_set_quiet;

  always_comb begin
    for (int unsigned set = 0; set < BTB_READ_SETS; set++) begin
      model_row_matches[set] = 1'b1;
      unread_set_quiet[set]  = 1'b1;
      for (int unsigned way = 0; way < BTB_WAYS; way++) begin
        if (btb_bpu_ways_p1[set*BTB_WAYS+way].entry !==
            btb_entry_t'(model_visible[set][way*BTB_CODE_WIDTH+:SECDED_DATA_WIDTH])) begin
          model_row_matches[set] = 1'b0;
        end
        if (btb_bpu_ways_p1[set*BTB_WAYS+way].hit || btb_bpu_ways_p1[set*BTB_WAYS+way].error) begin
          unread_set_quiet[set] = 1'b0;
        end
      end
    end
  end

  a_read_sets_match_model :
  assert property (@(posedge clk) disable iff (!rst_n) btb_bpu_read_p1 === model_valid);

  // A set is reported offline when its row was offline at the lookup or went offline since
  a_offline_sets_match_model :
  assert property (@(posedge clk) disable iff (!rst_n) btb_bpu_offline_p1 === model_offline);

  for (genvar set = 0; set < BTB_READ_SETS; set++) begin : g_read_set
    a_read_row_matches_model :
    assert property (@(posedge clk) disable iff (!rst_n)
      model_valid[set] |-> model_row_matches[set]);

    a_unread_set_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
      !model_valid[set] |-> unread_set_quiet[set]);
  end

  // Classify each launched set that gets no row of its own. The top level never meets the first
  // two, because a forced request and a queued BTB scrub both hold P0, so the unit testbench
  // covers them.
  logic [BTB_READ_SETS-1:0] lost_forced;
  logic [BTB_READ_SETS-1:0] lost_scrub;
  logic [BTB_READ_SETS-1:0] lost_offline;

  always_comb begin
    for (int unsigned set = 0; set < BTB_READ_SETS; set++) begin
      logic [BTB_BANK_WIDTH-1:0] bank;
      logic                      lost;
      bank = bank_of_set(launch_set[set]);
      lost_offline[set] = bpu_btb_lookup_valid_p0 &&
          row_offline(offline, bank, row_of_set(launch_set[set]));
      lost = bpu_btb_lookup_valid_p0 && !launch_read[set] && !launch_served[set] &&
          !lost_offline[set];
      lost_forced[set] = lost && request_taken && safety_btb_maint.request.forced &&
          maint_bank[bank];
      lost_scrub[set] = lost && (scrub_write_bank[bank] ||
          (busy_bank[bank] && !maint_bank[bank]) ||
          (maint_bank[bank] && safety_btb_maint.request.op == MAINT_SCRUB));
    end
  end

  for (genvar set = 0; set < BTB_READ_SETS; set++) begin : g_lost_set
    c_lost_forced :
    cover property (@(posedge clk) disable iff (!rst_n) lost_forced[set]);

    c_lost_scrub :
    cover property (@(posedge clk) disable iff (!rst_n) lost_scrub[set]);

    c_lost_offline :
    cover property (@(posedge clk) disable iff (!rst_n) lost_offline[set]);
  end

  // Cover the maintenance operations
  c_scrub_taken :
  cover property (@(posedge clk) disable iff (!rst_n)
    request_taken && safety_btb_maint.request.op == MAINT_SCRUB);

  c_lookup_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_lookup_valid_p0 && bank_read_p0 == '0 && reuse_p0 != 2'b11);

  c_forced_write_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    bpu_btb_update_valid && bpu_btb_update.force_write && !btb_bpu_update_ready);

endmodule
