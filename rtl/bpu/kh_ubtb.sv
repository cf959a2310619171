// Micro BTB

module kh_ubtb
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance
    input  array_maint_t  safety_ubtb_maint,
    output array_report_t ubtb_safety_report,

    // Lookup in P0
    input  logic                       bpu_ubtb_lookup_valid_p0,
    input  logic        [PC_WIDTH-1:0] bpu_ubtb_lookup_pc_p0,
    output ubtb_guess_t                ubtb_bpu_guess_p0,

    // Write from P3, dropped when the FTQ does not take the block
    input logic        bpu_ubtb_write_valid_p3,
    input logic        bpu_ubtb_write_drop_p3,
    input ubtb_write_t bpu_ubtb_write_p3
);

  // Tree nodes sit at heap positions 1 to 31, leaves at 32 to 63
  localparam int unsigned TREE_LEVELS = UBTB_INDEX_WIDTH;

  typedef logic [UBTB_ENTRIES-1:0] entry_mask_t;
  typedef logic [UBTB_ENTRIES-1:0] tree_t;
  typedef logic [UBTB_INDEX_WIDTH-1:0] entry_index_t;

  // Point every node on the path to a leaf away from it
  function automatic tree_t tree_touch(tree_t tree, entry_index_t index);
    tree_t       touched;
    int unsigned node;
    touched = tree;
    node    = 1;
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      touched[node] = !index[TREE_LEVELS-1-level];
      node          = 2 * node + int'(index[TREE_LEVELS-1-level]);
    end
    return touched;
  endfunction

  // Follow the nodes from the root to the victim
  function automatic entry_index_t tree_victim(tree_t tree);
    entry_index_t victim;
    int unsigned  node;
    victim = '0;
    node   = 1;
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      victim[TREE_LEVELS-1-level] = tree[node];
      node                        = 2 * node + int'(tree[node]);
    end
    return victim;
  endfunction

  ubtb_entry_t entry_q[UBTB_ENTRIES];
  tree_t       tree_q;

  // Maintenance port; while offline every lookup misses and every write is dropped
  localparam int unsigned ENTRY_WIDTH = $bits(ubtb_entry_t);

  logic                                             maint_offline;
  entry_mask_t                                      maint_write;
  entry_mask_t                                      maint_clear;
  logic         [ ENTRY_WIDTH-1:0]                  maint_write_entry;
  logic         [UBTB_ENTRIES-1:0][ENTRY_WIDTH-1:0] entry_bits;
  array_error_t                                     error_q;

  always_comb begin
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) entry_bits[entry] = entry_q[entry];
  end

  kh_flop_maint #(
      .ENTRIES(UBTB_ENTRIES),
      .WIDTH  (ENTRY_WIDTH)
  ) u_maint (
      .clk        (clk),
      .rst_n      (rst_n),
      .maint      (safety_ubtb_maint),
      .error      (error_q),
      .report     (ubtb_safety_report),
      .entry      (entry_bits),
      .offline    (maint_offline),
      .write      (maint_write),
      .write_entry(maint_write_entry),
      .clear      (maint_clear)
  );

  // Compare every entry with the lookup and the write
  logic        [UBTB_TAG_WIDTH-1:0] lookup_tag_p0;
  logic        [UBTB_TAG_WIDTH-1:0] write_tag_p3;
  entry_mask_t                      entry_error;
  entry_mask_t                      lookup_match_p0;
  entry_mask_t                      lookup_hit_p0;
  entry_mask_t                      write_match_p3;

  assign lookup_tag_p0 = bpu_ubtb_lookup_pc_p0[UBTB_TAG_WIDTH:1];
  assign write_tag_p3  = bpu_ubtb_write_p3.start_pc[UBTB_TAG_WIDTH:1];

  for (genvar entry = 0; entry < UBTB_ENTRIES; entry++) begin : g_compare
    assign entry_error[entry] = ^entry_q[entry];
    assign lookup_match_p0[entry] = entry_q[entry].data.tag == lookup_tag_p0;
    assign lookup_hit_p0[entry] = entry_q[entry].data.valid && lookup_match_p0[entry] &&
        !entry_error[entry] && !maint_offline;
    assign write_match_p3[entry] = entry_q[entry].data.valid &&
        entry_q[entry].data.tag == write_tag_p3;
  end

  // Merge the hitting entries
  // Only a corrupt tag makes two entries hit, and the OR of both is then left for P1 to correct.
  always_comb begin
    logic [TARGET_WIDTH-1:0] next_pc;
    ubtb_bpu_guess_p0 = '0;
    next_pc           = '0;
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      if (lookup_hit_p0[entry]) begin
        ubtb_bpu_guess_p0.index |= UBTB_INDEX_WIDTH'(entry);
        ubtb_bpu_guess_p0.tagged_direction |= entry_q[entry].data.tagged_direction;
        ubtb_bpu_guess_p0.end_halfword |= entry_q[entry].data.end_halfword;
        ubtb_bpu_guess_p0.history = history_shift_e'(ubtb_bpu_guess_p0.history |
                                                     entry_q[entry].data.history);
        next_pc |= entry_q[entry].data.next_pc;
      end
    end
    ubtb_bpu_guess_p0.hit     = |lookup_hit_p0;
    ubtb_bpu_guess_p0.next_pc = {next_pc, 1'b0};
  end

  // Clear an entry whose tag matched a launched lookup with a parity error
  entry_mask_t error_clear_p0;

  assign error_clear_p0 = {UBTB_ENTRIES{bpu_ubtb_lookup_valid_p0 && !maint_offline}} &
      lookup_match_p0 & entry_error;

  // Pick the entry to write: the one holding the tag, else the tree's victim
  logic         write_store_p3;
  logic         write_found_p3;
  entry_index_t write_found_index_p3;
  entry_index_t write_index_p3;
  entry_mask_t  write_target_p3;
  entry_mask_t  write_clear_p3;
  ubtb_entry_t  write_entry_p3;

  always_comb begin
    write_found_index_p3 = '0;
    for (int entry = UBTB_ENTRIES - 1; entry >= 0; entry--) begin
      if (write_match_p3[entry]) write_found_index_p3 = UBTB_INDEX_WIDTH'(entry);
    end
  end

  // The target and clear masks leave out the drop, which the entries take in their last select
  logic write_store_candidate_p3;

  assign write_found_p3 = |write_match_p3;
  assign write_store_candidate_p3 = bpu_ubtb_write_valid_p3 && !bpu_ubtb_write_p3.invalidate &&
      !maint_offline;
  assign write_store_p3 = write_store_candidate_p3 && !bpu_ubtb_write_drop_p3;
  assign write_index_p3 = write_found_p3 ? write_found_index_p3 : tree_victim(tree_q);

  always_comb begin
    write_target_p3 = '0;
    if (write_store_candidate_p3) write_target_p3[write_index_p3] = 1'b1;
  end

  // Clear every other entry with the tag, so a tag is never held twice
  assign write_clear_p3 = (bpu_ubtb_write_valid_p3 && !maint_offline) ?
      write_match_p3 & ~write_target_p3 : '0;

  always_comb begin
    write_entry_p3.data.tagged_direction = bpu_ubtb_write_p3.tagged_direction;
    write_entry_p3.data.valid            = 1'b1;
    write_entry_p3.data.tag              = write_tag_p3;
    write_entry_p3.data.end_halfword     = bpu_ubtb_write_p3.end_halfword;
    write_entry_p3.data.history          = bpu_ubtb_write_p3.history;
    write_entry_p3.data.next_pc          = bpu_ubtb_write_p3.next_pc[PC_WIDTH-1:1];
    write_entry_p3.parity                = ubtb_parity(write_entry_p3.data);
  end

  // Store the entries; a maintenance request takes the entry over a write from P3
  // The FTQ's ready and the restart arrive late in the cycle, so the drop of the P3 write enters
  // the last select of each entry. Reset leaves the all-zero entry, which is a clean empty one.
  ubtb_entry_t                    entry_kept        [UBTB_ENTRIES];
  ubtb_entry_t                    entry_written     [UBTB_ENTRIES];
  logic        [UBTB_ENTRIES-1:0] entry_write_select;

  always_comb begin
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      entry_kept[entry] = entry_q[entry];
      if (maint_write[entry]) entry_kept[entry] = ubtb_entry_t'(maint_write_entry);
      else if (maint_clear[entry] || error_clear_p0[entry]) entry_kept[entry] = '0;

      entry_written[entry] = write_target_p3[entry] ? write_entry_p3 : '0;
      entry_write_select[entry] = (write_target_p3[entry] || write_clear_p3[entry]) &&
          !maint_write[entry] && !maint_clear[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) entry_q[entry] <= '0;
    end else begin
      for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
        entry_q[entry] <= entry_write_select[entry] && !bpu_ubtb_write_drop_p3 ?
            entry_written[entry] : entry_kept[entry];
      end
    end
  end

  // Touch the tree with the lookup hit, then with the written entry
  logic  tree_load;
  tree_t tree_next;

  always_comb begin
    tree_next = tree_q;
    if (bpu_ubtb_lookup_valid_p0 && ubtb_bpu_guess_p0.hit) begin
      tree_next = tree_touch(tree_next, ubtb_bpu_guess_p0.index);
    end
    if (write_store_p3) tree_next = tree_touch(tree_next, write_index_p3);
  end

  assign tree_load = (bpu_ubtb_lookup_valid_p0 && ubtb_bpu_guess_p0.hit) || write_store_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_q <= '0;
    end else if (tree_load) begin
      tree_q <= tree_next;
    end
  end

  // The write finds its entry by tag, so the P0 hit and index it carries are not needed
  logic unused_write_fields;

  assign unused_write_fields = ^{bpu_ubtb_write_p3.hit, bpu_ubtb_write_p3.index,
                                 bpu_ubtb_write_p3.next_pc[0], bpu_ubtb_write_p3.start_pc[0],
                                 bpu_ubtb_write_p3.start_pc[PC_WIDTH-1:UBTB_TAG_WIDTH+1],
                                 bpu_ubtb_lookup_pc_p0[0],
                                 bpu_ubtb_lookup_pc_p0[PC_WIDTH-1:UBTB_TAG_WIDTH+1], tree_q[0]};

  // Report the corrupt entries that a launched lookup cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      error_q.valid    <= |error_clear_p0;
      error_q.detected <= ERROR_UNITS'(error_clear_p0);
    end
  end

endmodule
