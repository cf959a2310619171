// Micro BTB checker

module kh_ubtb_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                       bpu_ubtb_lookup_valid_p0,
    input logic        [PC_WIDTH-1:0] bpu_ubtb_lookup_pc_p0,
    input ubtb_guess_t                ubtb_bpu_guess_p0,
    input logic                       bpu_ubtb_write_valid_p3,
    input logic                       bpu_ubtb_write_drop_p3,
    input ubtb_write_t                bpu_ubtb_write_p3,

    // Entries, replacement tree and the entries written or cleared
    input ubtb_entry_t                    entry_q        [UBTB_ENTRIES],
    input logic        [UBTB_ENTRIES-1:0] tree_q,
    input logic        [UBTB_ENTRIES-1:0] write_target_p3,
    input logic        [UBTB_ENTRIES-1:0] write_clear_p3,
    input logic        [UBTB_ENTRIES-1:0] error_clear_p0,
    input ubtb_entry_t                    write_entry_p3,

    // Maintenance: offline level, entries it writes or clears, and the error report
    input logic                                           maint_offline,
    input logic                        [UBTB_ENTRIES-1:0] maint_write,
    input logic                        [UBTB_ENTRIES-1:0] maint_clear,
    input kh_safety_pkg::array_error_t                    error_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Single bit flips of the entries, as a testbench injects them, leave odd parity. Every check of
  // stored state therefore looks only at clean entries, so that an injected error never fires it.

  typedef logic [UBTB_ENTRIES-1:0] entry_mask_t;

  // A drop cancels the P3 write in its cycle, and the unit's masks leave it out
  logic        write_valid;
  entry_mask_t write_target;
  entry_mask_t write_clear;

  assign write_valid  = bpu_ubtb_write_valid_p3 && !bpu_ubtb_write_drop_p3;
  assign write_target = bpu_ubtb_write_drop_p3 ? '0 : write_target_p3;
  assign write_clear  = bpu_ubtb_write_drop_p3 ? '0 : write_clear_p3;

  logic        [UBTB_TAG_WIDTH-1:0] lookup_tag;
  logic        [UBTB_TAG_WIDTH-1:0] write_tag;
  entry_mask_t                      entry_clean;
  entry_mask_t                      entry_valid;
  entry_mask_t                      lookup_match;
  entry_mask_t                      write_match;
  entry_mask_t                      written_q;
  entry_mask_t                      maint_written_q;
  entry_mask_t                      cleared_q;
  entry_mask_t                      changed_clean;
  ubtb_entry_t                      written_entry_q;
  ubtb_entry_t                      entry_last_q    [UBTB_ENTRIES];
  logic                             duplicate_tag;
  logic                             write_store;

  assign lookup_tag  = bpu_ubtb_lookup_pc_p0[UBTB_TAG_WIDTH:1];
  assign write_tag   = bpu_ubtb_write_p3.start_pc[UBTB_TAG_WIDTH:1];
  assign write_store = write_valid && !bpu_ubtb_write_p3.invalidate && !maint_offline;

  // Classify every entry
  always_comb begin
    for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
      entry_clean[entry] = !(^entry_q[entry]);
      entry_valid[entry] = entry_q[entry].data.valid;
      lookup_match[entry] = entry_q[entry].data.tag == lookup_tag;
      write_match[entry] = entry_q[entry].data.tag == write_tag;
      changed_clean[entry] = entry_clean[entry] && entry_valid[entry] &&
          entry_q[entry] != entry_last_q[entry];
    end
  end

  // Look for two clean valid entries with one tag
  always_comb begin
    duplicate_tag = 1'b0;
    for (int unsigned first = 0; first < UBTB_ENTRIES; first++) begin
      for (int unsigned second = first + 1; second < UBTB_ENTRIES; second++) begin
        if (entry_clean[first] && entry_clean[second] && entry_valid[first] &&
            entry_valid[second] && entry_q[first].data.tag == entry_q[second].data.tag) begin
          duplicate_tag = 1'b1;
        end
      end
    end
  end

  // Remember the entries and what the last cycle wrote or cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q       <= '0;
      maint_written_q <= '0;
      cleared_q       <= '0;
      written_entry_q <= '0;
      for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) entry_last_q[entry] <= '0;
    end else begin
      written_q       <= write_target & ~maint_write & ~maint_clear;
      maint_written_q <= maint_write | maint_clear;
      cleared_q       <= (write_clear | error_clear_p0) & ~write_target & ~maint_write;
      written_entry_q <= write_entry_p3;
      for (int unsigned entry = 0; entry < UBTB_ENTRIES; entry++) begin
        entry_last_q[entry] <= entry_q[entry];
      end
    end
  end

  // Check reset and unknowns
  empty_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !ubtb_bpu_guess_p0.hit);

  valids_known :
  assert property (!$isunknown(
      {
        bpu_ubtb_lookup_valid_p0,
        bpu_ubtb_write_valid_p3,
        bpu_ubtb_write_drop_p3,
        ubtb_bpu_guess_p0.hit,
        tree_q
      }
  ));

  guess_known :
  assert property (ubtb_bpu_guess_p0.hit |-> !$isunknown(ubtb_bpu_guess_p0));

  write_known :
  assert property (bpu_ubtb_write_valid_p3 |-> !$isunknown(bpu_ubtb_write_p3));

  // Check the lookup
  hit_from_clean_entry :
  assert property (ubtb_bpu_guess_p0.hit |->
                   entry_clean[ubtb_bpu_guess_p0.index] &&
                   entry_valid[ubtb_bpu_guess_p0.index] &&
                   lookup_match[ubtb_bpu_guess_p0.index] &&
                   ubtb_bpu_guess_p0.next_pc ==
                   {entry_q[ubtb_bpu_guess_p0.index].data.next_pc, 1'b0} &&
                   ubtb_bpu_guess_p0.tagged_direction ==
                   entry_q[ubtb_bpu_guess_p0.index].data.tagged_direction);

  hit_when_clean_match :
  assert property (|(lookup_match & entry_clean & entry_valid) && !maint_offline |->
                   ubtb_bpu_guess_p0.hit);

  error_clear_exact :
  assert property (error_clear_p0 ==
                   ({UBTB_ENTRIES{bpu_ubtb_lookup_valid_p0 && !maint_offline}} & lookup_match &
                    ~entry_clean));

  // Check the writes
  write_one_target :
  assert property (write_store |-> $onehot(write_target));

  no_target_without_store :
  assert property (!write_store |-> write_target == '0);

  write_to_holder :
  assert property (write_store && |(write_match & entry_valid) |->
                   |(write_target & write_match & entry_valid));

  write_clears_other_holders :
  assert property (write_valid && !maint_offline |->
                   write_clear == (write_match & entry_valid & ~write_target));

  // Check the offline array: no hit, no clear and no write from P3
  offline_no_hit :
  assert property (maint_offline |-> !ubtb_bpu_guess_p0.hit);

  offline_no_write :
  assert property (maint_offline |->
                   write_target == '0 && write_clear == '0 && error_clear_p0 == '0);

  offline_tree_stable :
  assert property (maint_offline |=> $stable(tree_q));

  // Check the error report
  error_reports_clears :
  assert property (error_q.valid == $past(
      |error_clear_p0
  ) && error_q.detected == kh_safety_pkg::ERROR_UNITS'($past(
      error_clear_p0
  )) && error_q.corrected == '0 && error_q.index == '0);

  write_entry_encoded :
  assert property (write_store |->
                   !(^write_entry_p3) && write_entry_p3.data.valid &&
                   write_entry_p3.data.tag == write_tag &&
                   write_entry_p3.data.tagged_direction == bpu_ubtb_write_p3.tagged_direction &&
                   write_entry_p3.data.end_halfword == bpu_ubtb_write_p3.end_halfword &&
                   write_entry_p3.data.history == bpu_ubtb_write_p3.history &&
                   write_entry_p3.data.next_pc == bpu_ubtb_write_p3.next_pc[PC_WIDTH-1:1]);

  // Check the stored state
  tags_unique :
  assert property (!duplicate_tag);

  written_entry_stored :
  assert property ((written_q & entry_clean) != '0 |-> entry_q[$clog2(
      written_q
  )] == written_entry_q);

  cleared_entry_empty :
  assert property ((cleared_q & entry_clean & entry_valid) == '0);

  entries_change_only_on_write :
  assert property ((changed_clean & ~written_q & ~maint_written_q) == '0);

  tree_changes_only_on_use :
  assert property (!write_store && !(bpu_ubtb_lookup_valid_p0 && ubtb_bpu_guess_p0.hit) |=> $stable(
      tree_q
  ));

  // Cover hits, corrupt entries, replacement and clears
  hit_seen :
  cover property (bpu_ubtb_lookup_valid_p0 && ubtb_bpu_guess_p0.hit);

  error_clear_seen :
  cover property (|error_clear_p0);

  offline_write_dropped_seen :
  cover property (maint_offline && write_valid);

  offline_lookup_seen :
  cover property (maint_offline && bpu_ubtb_lookup_valid_p0 && |(lookup_match & entry_valid));

  write_over_holder_seen :
  cover property (write_store && |(write_match & entry_valid));

  write_to_victim_seen :
  cover property (write_store && (write_match & entry_valid) == '0 && &entry_valid);

  invalidate_seen :
  cover property (write_valid && bpu_ubtb_write_p3.invalidate &&
                  |(write_match & entry_valid));

  write_with_hit_seen :
  cover property (write_store && bpu_ubtb_lookup_valid_p0 && ubtb_bpu_guess_p0.hit);

endmodule
