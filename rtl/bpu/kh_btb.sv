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

    // Training write
    input  logic        bpu_btb_update_valid,
    input  btb_update_t bpu_btb_update,
    output logic        btb_bpu_update_ready
);

  localparam int unsigned LOOKUP_SETS = 2;

  typedef logic [BTB_SET_WIDTH-1:0] btb_set_t;
  typedef logic [BTB_BANK_ROW_WIDTH-1:0] bank_row_t;
  typedef logic [BTB_BANKS-1:0] bank_mask_t;
  typedef logic [BTB_TAG_WIDTH-1:0] btb_tag_t;
  typedef secded_code_t [BTB_WAYS-1:0] btb_row_t;

  // Decode the bank bits of a set
  function automatic bank_mask_t bank_of(logic [BTB_BANK_WIDTH-1:0] set_bank);
    bank_mask_t mask;
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      mask[bank] = set_bank == BTB_BANK_WIDTH'(bank);
    end
    return mask;
  endfunction

  // Sets and tags of the start window and the next window

  logic     [   PC_WIDTH-1:0] window_end_p0;
  btb_set_t [LOOKUP_SETS-1:0] lookup_set_p0;
  btb_tag_t [LOOKUP_SETS-1:0] lookup_tag_p0;

  assign window_end_p0 = {
    bpu_btb_lookup_pc_p0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };
  assign lookup_set_p0[0] = btb_set(bpu_btb_lookup_pc_p0);
  assign lookup_set_p0[1] = btb_set(window_end_p0);
  assign lookup_tag_p0[0] = btb_tag(bpu_btb_lookup_pc_p0);
  assign lookup_tag_p0[1] = btb_tag(window_end_p0);

  // Reuse buffer: the two sets of the last launched lookup

  logic                                          reuse_valid_q;
  btb_set_t   [LOOKUP_SETS-1:0]                  reuse_set_q;
  btb_row_t   [LOOKUP_SETS-1:0]                  reuse_row_q;
  bank_mask_t [LOOKUP_SETS-1:0]                  read_bank_p1;
  btb_tag_t   [LOOKUP_SETS-1:0]                  tag_p1;
  btb_row_t   [LOOKUP_SETS-1:0]                  row_p1;

  // Find each set of the lookup in the buffer
  logic       [LOOKUP_SETS-1:0][LOOKUP_SETS-1:0] reuse_hit_p0;
  logic       [LOOKUP_SETS-1:0]                  reuse_p0;
  logic       [LOOKUP_SETS-1:0]                  read_p0;
  bank_mask_t [LOOKUP_SETS-1:0]                  read_bank_p0;

  always_comb begin
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      for (int unsigned held = 0; held < LOOKUP_SETS; held++) begin
        reuse_hit_p0[set][held] = reuse_valid_q && reuse_set_q[held] == lookup_set_p0[set];
      end
      reuse_p0[set]     = |reuse_hit_p0[set];
      read_p0[set]      = bpu_btb_lookup_valid_p0 && !reuse_p0[set];
      read_bank_p0[set] = read_p0[set] ? bank_of(lookup_set_p0[set][BTB_BANK_WIDTH-1:0]) : '0;
    end
  end

  // Bank reads of the lookup
  // The two sets are consecutive, so they never share a bank.
  bank_mask_t                 bank_read_p0;
  bank_row_t  [BTB_BANKS-1:0] bank_row_p0;
  bank_mask_t                 start_bank_p0;

  assign bank_read_p0  = read_bank_p0[0] | read_bank_p0[1];
  assign start_bank_p0 = bank_of(lookup_set_p0[0][BTB_BANK_WIDTH-1:0]);

  always_comb begin
    for (int unsigned bank = 0; bank < BTB_BANKS; bank++) begin
      bank_row_p0[bank] = start_bank_p0[bank] ?
          lookup_set_p0[0][BTB_SET_WIDTH-1:BTB_BANK_WIDTH] :
          lookup_set_p0[1][BTB_SET_WIDTH-1:BTB_BANK_WIDTH];
    end
  end

  // Training write on a bank that the lookup leaves free

  btb_row_t   update_row;
  bank_mask_t update_bank;
  logic       update_fire;
  bank_mask_t bank_write;

  always_comb begin
    for (int unsigned way = 0; way < BTB_WAYS; way++) begin
      update_row[way] = secded_encode(secded_data_t'(bpu_btb_update.ways[way]));
    end
  end

  assign update_bank          = bank_of(bpu_btb_update.set[BTB_BANK_WIDTH-1:0]);
  assign btb_bpu_update_ready = (update_bank & bank_read_p0) == '0;
  assign update_fire          = bpu_btb_update_valid && btb_bpu_update_ready;
  assign bank_write           = update_fire ? update_bank : '0;

  // Banks

  btb_row_t [BTB_BANKS-1:0] bank_read_data;

  for (genvar bank = 0; bank < BTB_BANKS; bank++) begin : g_bank
    kh_ram_1rw #(
        .DEPTH(BTB_BANK_ROWS),
        .WIDTH(BTB_ROW_WIDTH)
    ) u_ram (
        .clk(clk),
        .enable(bank_read_p0[bank] || bank_write[bank]),
        .write_enable(bank_write[bank]),
        .address     (bank_read_p0[bank] ? bank_row_p0[bank] :
                                           bpu_btb_update.set[BTB_SET_WIDTH-1:BTB_BANK_WIDTH]),
        .write_data(update_row),
        .read_data(bank_read_data[bank])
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

  // Refill the buffer
  // A row read from a bank is captured at the end of its read cycle, so a held P1 never needs the
  // bank again and a write to that bank can go ahead. A write to a buffered set replaces the row.
  btb_set_t [LOOKUP_SETS-1:0] reuse_set_next;
  btb_row_t [LOOKUP_SETS-1:0] reuse_row_next;
  logic     [LOOKUP_SETS-1:0] reuse_row_enable;
  logic     [LOOKUP_SETS-1:0] update_hit;

  assign reuse_set_next = bpu_btb_lookup_valid_p0 ? lookup_set_p0 : reuse_set_q;

  always_comb begin
    for (int unsigned set = 0; set < LOOKUP_SETS; set++) begin
      update_hit[set] = update_fire && (bpu_btb_lookup_valid_p0 || reuse_valid_q) &&
          bpu_btb_update.set == reuse_set_next[set];
      if (bpu_btb_lookup_valid_p0) begin
        reuse_row_next[set]   = reuse_hit_p0[set][0] ? row_p1[0] : row_p1[1];
        reuse_row_enable[set] = reuse_p0[set];
      end else begin
        reuse_row_next[set]   = row_p1[set];
        reuse_row_enable[set] = read_bank_p1[set] != '0 || update_hit[set];
      end
      if (update_hit[set]) reuse_row_next[set] = update_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_valid_q <= 1'b0;
      reuse_set_q   <= '0;
      read_bank_p1  <= '0;
    end else begin
      if (bpu_btb_lookup_valid_p0) begin
        reuse_valid_q <= 1'b1;
        reuse_set_q   <= lookup_set_p0;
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

  // Tag compare on the raw entry, with the code check beside it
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
        btb_bpu_ways_p1[set*BTB_WAYS+way].entry = entry;
        btb_bpu_ways_p1[set*BTB_WAYS+way].hit = reuse_valid_q && entry.valid &&
            entry.tag == tag_p1[set];
        btb_bpu_ways_p1[set*BTB_WAYS+way].error = reuse_valid_q && (syndrome != '0 || ^code);
      end
    end
  end

  // A held P1 has its rows in the buffer after the read cycle, so the hold blocks no bank. A forced
  // write needs nothing here, because kh_bpu launches no lookup in its cycle.
  logic unused_inputs;

  assign unused_inputs = ^{
    bpu_btb_hold_p1,
    bpu_btb_update.force_write,
    window_end_p0[PC_WIDTH-1],
    window_end_p0[WINDOW_OFFSET_WIDTH-1:0]
  };

  // Maintenance port idle
  logic unused_maint;

  assign unused_maint = ^{safety_btb_maint, safety_btb_retired_ways};

  assign btb_safety_report = '0;

endmodule
