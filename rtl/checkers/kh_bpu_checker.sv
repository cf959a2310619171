// Prediction pipeline checker

module kh_bpu_checker
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         [PC_WIDTH-1:0] soc_bpu_boot_pc,
    input logic                        ftq_bpu_restart_valid,
    input bpu_restart_t                ftq_bpu_restart,
    input logic                        bpu_ftq_write_valid_p3,
    input ftq_block_t                  bpu_ftq_block_p3,
    input logic                        ftq_bpu_ready,

    // Stage registers
    input logic                      valid_p0,
    input logic       [PC_WIDTH-1:0] pc_p0,
    input logic                      valid_p1,
    input logic                      valid_p2,
    input ftq_block_t                block_p1,
    input ftq_block_t                block_p2,
    input logic                      sequential_p1,
    input logic                      sequential_p2
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                         write_fire;
  logic                         boot_seen;
  logic          [PC_WIDTH-1:0] expected_start_pc;
  logic                         expected_retry;
  target_fault_e                expected_target_fault;

  assign write_fire = bpu_ftq_write_valid_p3 && ftq_bpu_ready && !ftq_bpu_restart_valid;

  // Check reset and unknowns
  write_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !bpu_ftq_write_valid_p3);

  valids_known :
  assert property (!$isunknown({valid_p0, valid_p1, valid_p2, bpu_ftq_write_valid_p3}));

  inputs_known :
  assert property (!$isunknown({ftq_bpu_ready, ftq_bpu_restart_valid}));

  write_block_known :
  assert property (bpu_ftq_write_valid_p3 |-> !$isunknown(bpu_ftq_block_p3));

  // Check the inputs
  boot_pc_aligned :
  assert property (!boot_seen |-> soc_bpu_boot_pc[0] == 1'b0);

  restart_pc_aligned :
  assert property (ftq_bpu_restart_valid |-> ftq_bpu_restart.pc[0] == 1'b0);

  // Check the write handshake
  write_held_until_ready :
  assert property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && !ftq_bpu_restart_valid |=>
                   bpu_ftq_write_valid_p3 && $stable(
      bpu_ftq_block_p3
  ));

  pipeline_held_while_stalled :
  assert property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && !ftq_bpu_restart_valid |=> $stable(
      pc_p0
  ) && $stable(
      valid_p1
  ) && $stable(
      valid_p2
  ));

  // Expect one block a cycle once P0 runs
  full_rate :
  assert property ((valid_p0 && !ftq_bpu_restart_valid) [* 3] |=> bpu_ftq_write_valid_p3);

  // Check the restart
  restart_clears_pipeline :
  assert property (ftq_bpu_restart_valid |=> valid_p0 && pc_p0 == $past(
      ftq_bpu_restart.pc
  ) && !valid_p1 && !valid_p2 && !bpu_ftq_write_valid_p3);

  // Check sequential blocks
  function automatic logic sequential_block_ok(input ftq_block_t block);
    logic [PC_WIDTH-1:0] length;
    length = block.end_pc - block.start_pc;
    return block.start_pc[0] == 1'b0 && block.end_pc == window_base(
        block.start_pc
    ) + PC_WIDTH'(WINDOW_BYTES) && length != '0 && length <= PC_WIDTH'(WINDOW_BYTES) &&
        block.end_kind == END_WINDOW && block.end_cfi == CFI_NONE &&
        block.next_pc == block.end_pc && block.branch_valid == '0;
  endfunction

  write_block_sequential :
  assert property (bpu_ftq_write_valid_p3 |-> sequential_block_ok(bpu_ftq_block_p3));

  restart_block_sequential_p1 :
  assert property (valid_p1 && sequential_p1 |-> sequential_block_ok(block_p1));

  restart_block_sequential_p2 :
  assert property (valid_p2 && sequential_p2 |-> sequential_block_ok(block_p2));


  // Track the expected start of the next written block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_seen             <= 1'b0;
      expected_start_pc     <= '0;
      expected_retry        <= 1'b0;
      expected_target_fault <= TARGET_FAULT_NONE;
    end else begin
      boot_seen <= 1'b1;
      if (ftq_bpu_restart_valid) begin
        expected_start_pc     <= ftq_bpu_restart.pc;
        expected_retry        <= ftq_bpu_restart.retry;
        expected_target_fault <= ftq_bpu_restart.target_fault;
      end else if (!boot_seen) begin
        expected_start_pc     <= soc_bpu_boot_pc;
        expected_retry        <= 1'b0;
        expected_target_fault <= TARGET_FAULT_NONE;
      end else if (write_fire) begin
        expected_start_pc     <= bpu_ftq_block_p3.next_pc;
        expected_retry        <= 1'b0;
        expected_target_fault <= TARGET_FAULT_NONE;
      end
    end
  end

  write_follows_previous :
  assert property (write_fire && boot_seen |-> bpu_ftq_block_p3.start_pc == expected_start_pc);

  write_carries_restart_flags :
  assert property (write_fire && boot_seen |->
                   bpu_ftq_block_p3.retry == expected_retry &&
                   bpu_ftq_block_p3.target_fault == expected_target_fault);

  write_only_after_start :
  assert property (bpu_ftq_write_valid_p3 |-> boot_seen);

  // Cover stalls and restarts
  stall_seen :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready);

  restart_while_stalled :
  cover property (bpu_ftq_write_valid_p3 && !ftq_bpu_ready && ftq_bpu_restart_valid);

  restart_with_fault :
  cover property (write_fire && bpu_ftq_block_p3.target_fault != TARGET_FAULT_NONE);

endmodule
