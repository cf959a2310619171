// Return stack checker

module kh_ras_checker
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input ras_checkpoint_t                ras_bpu_checkpoint_p2,
    input logic                           bpu_ras_update_valid_p2,
    input logic                           bpu_ras_update_drop_p2,
    input logic                           bpu_ras_push_p2,
    input logic                           bpu_ras_pop_p2,
    input logic            [PC_WIDTH-1:0] bpu_ras_push_address_p2,
    input logic                           bpu_ras_repair_valid,
    input ras_repair_t                    bpu_ras_repair,

    // Stack
    input ras_entry_t                         entry_q  [RAS_ENTRIES],
    input logic       [RAS_POINTER_WIDTH-1:0] pointer_q,

    // Maintenance: offline level, entries it writes or clears, and the error report
    input logic                                          maint_offline,
    input logic                        [RAS_ENTRIES-1:0] maint_write,
    input logic                        [RAS_ENTRIES-1:0] maint_clear,
    input kh_safety_pkg::array_error_t                   error_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic update_valid;
  logic update_push;
  logic update_pop;
  logic stack_write;
  logic top_corrupt;

  // Stack writes land only while online, and a maintenance write to the same entry wins
  assign stack_write = !maint_offline;
  assign top_corrupt = ^entry_q[pointer_q];

  // A restart in the cycle drops the update
  assign update_valid = bpu_ras_update_valid_p2 && !bpu_ras_update_drop_p2;

  assign update_push = update_valid && bpu_ras_push_p2 && !bpu_ras_repair_valid;
  assign update_pop  = update_valid && bpu_ras_pop_p2 && !bpu_ras_repair_valid;

  // Track the pointer and the entries written in the last cycle
  // A testbench can flip stored bits, so the entry checks skip entries with odd parity.
  typedef logic [RAS_POINTER_WIDTH-1:0] ras_pointer_t;

  ras_pointer_t expected_pointer_q;
  logic         pushed_q;
  ras_pointer_t pushed_pointer_q;
  ras_data_t    pushed_data_q;
  logic         restored_q;
  ras_pointer_t restored_pointer_q;
  ras_data_t    restored_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_pointer_q <= '0;
      pushed_q           <= 1'b0;
      pushed_pointer_q   <= '0;
      pushed_data_q      <= '0;
      restored_q         <= 1'b0;
      restored_pointer_q <= '0;
      restored_data_q    <= '0;
    end else begin
      pushed_q   <= 1'b0;
      restored_q <= 1'b0;
      if (bpu_ras_repair_valid) begin
        restored_q         <= stack_write;
        restored_pointer_q <= bpu_ras_repair.checkpoint.pointer;
        restored_data_q    <= bpu_ras_repair.checkpoint.top;
        if (bpu_ras_repair.push) begin
          expected_pointer_q    <= bpu_ras_repair.checkpoint.pointer + 1'b1;
          pushed_q              <= stack_write;
          pushed_pointer_q      <= bpu_ras_repair.checkpoint.pointer + 1'b1;
          pushed_data_q.valid   <= 1'b1;
          pushed_data_q.address <= bpu_ras_repair.push_address[PC_WIDTH-1:1];
        end else if (bpu_ras_repair.pop) begin
          expected_pointer_q <= bpu_ras_repair.checkpoint.pointer - 1'b1;
        end else begin
          expected_pointer_q <= bpu_ras_repair.checkpoint.pointer;
        end
      end else if (update_push) begin
        expected_pointer_q    <= expected_pointer_q + 1'b1;
        pushed_q              <= stack_write;
        pushed_pointer_q      <= expected_pointer_q + 1'b1;
        pushed_data_q.valid   <= 1'b1;
        pushed_data_q.address <= bpu_ras_push_address_p2[PC_WIDTH-1:1];
      end else if (update_pop) begin
        expected_pointer_q <= expected_pointer_q - 1'b1;
      end
    end
  end

  // Entries that maintenance wrote in the last cycle, and the corrupt top that a block cleared
  logic         [RAS_ENTRIES-1:0] maint_written_q;
  logic                           corrupt_clear_q;
  ras_pointer_t                   corrupt_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_written_q   <= '0;
      corrupt_clear_q   <= 1'b0;
      corrupt_pointer_q <= '0;
    end else begin
      maint_written_q <= maint_write | maint_clear;
      corrupt_clear_q   <= update_valid && top_corrupt && !maint_offline &&
          !bpu_ras_repair_valid && !maint_write[pointer_q] && !maint_clear[pointer_q];
      corrupt_pointer_q <= pointer_q;
    end
  end

  // Check reset and unknowns
  empty_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> pointer_q == '0 &&
                   !ras_bpu_checkpoint_p2.top.valid);

  valids_known :
  assert property (!$isunknown(
      {
        bpu_ras_update_valid_p2,
        bpu_ras_update_drop_p2,
        bpu_ras_repair_valid,
        pointer_q,
        ras_bpu_checkpoint_p2.top.valid
      }
  ));

  update_known :
  assert property (bpu_ras_update_valid_p2 |-> !$isunknown(
      {bpu_ras_push_p2, bpu_ras_pop_p2}
  ) && (!bpu_ras_push_p2 || !$isunknown(
      bpu_ras_push_address_p2
  )));

  repair_known :
  assert property (bpu_ras_repair_valid |-> !$isunknown(bpu_ras_repair));

  push_or_pop :
  assert property (bpu_ras_update_valid_p2 |-> !(bpu_ras_push_p2 && bpu_ras_pop_p2));

  repair_push_or_pop :
  assert property (bpu_ras_repair_valid |-> !(bpu_ras_repair.push && bpu_ras_repair.pop));

  // Check the top read
  checkpoint_is_top :
  assert property (ras_bpu_checkpoint_p2.pointer == pointer_q &&
                   ras_bpu_checkpoint_p2.top.address == entry_q[pointer_q].data.address &&
                   ras_bpu_checkpoint_p2.top.valid ==
                   (entry_q[pointer_q].data.valid && !(^entry_q[pointer_q]) && !maint_offline));

  // Check the pointer and the written entries
  pointer_follows_updates :
  assert property (pointer_q == expected_pointer_q);

  pushed_entry_stored :
  assert property (pushed_q && !maint_written_q[pushed_pointer_q] &&
                   !(^entry_q[pushed_pointer_q]) |->
                   entry_q[pushed_pointer_q].data == pushed_data_q);

  restored_entry_stored :
  assert property (restored_q && !maint_written_q[restored_pointer_q] &&
                   !(^entry_q[restored_pointer_q]) |->
                   entry_q[restored_pointer_q].data == restored_data_q);

  // Check the corrupt top: reported by a leaving block, then cleared unless a repair wrote
  error_reports_top :
  assert property (error_q.valid == $past(
      update_valid && top_corrupt && !maint_offline
  ) && error_q.detected == (error_q.valid ? kh_safety_pkg::ERROR_UNITS'(1) << $past(
      pointer_q
  ) : '0) && error_q.corrected == '0 && error_q.index == '0);

  corrupt_top_cleared :
  assert property (corrupt_clear_q |-> entry_q[corrupt_pointer_q] == '0);

  // Cover pushes, pops, wrap-around and repairs
  push_seen :
  cover property (update_push);

  pop_seen :
  cover property (update_pop);

  wrap_up_seen :
  cover property (update_push && pointer_q == '1);

  wrap_down_seen :
  cover property (update_pop && pointer_q == '0);

  push_then_pop_seen :
  cover property (update_push ##1 update_pop);

  repair_with_push_seen :
  cover property (bpu_ras_repair_valid && bpu_ras_repair.push);

  repair_with_pop_seen :
  cover property (bpu_ras_repair_valid && bpu_ras_repair.pop);

  corrupt_top_seen :
  cover property (update_valid && top_corrupt && !maint_offline);

  offline_push_seen :
  cover property (maint_offline && update_push);

  repair_over_update_seen :
  cover property (bpu_ras_repair_valid && update_valid &&
                  (bpu_ras_push_p2 || bpu_ras_pop_p2));

endmodule
