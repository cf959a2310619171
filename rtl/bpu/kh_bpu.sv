// Prediction pipeline

module kh_bpu
  import kh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Boot strap
    input logic [PC_WIDTH-1:0] soc_bpu_boot_pc,

    // Restart from the FTQ
    input logic         ftq_bpu_restart_valid,
    input bpu_restart_t ftq_bpu_restart,

    // Block write into the FTQ
    output logic       bpu_ftq_write_valid_p3,
    output ftq_block_t bpu_ftq_block_p3,
    input  logic       ftq_bpu_ready
);

  // Hold the PC in P0
  logic                         valid_p0;
  logic          [PC_WIDTH-1:0] pc_p0;
  logic                         retry_p0;
  logic                         sequential_p0;
  target_fault_e                target_fault_p0;

  // Carry the block through P1 to P3
  logic                         valid_p1;
  logic                         valid_p2;
  logic                         valid_p3;
  ftq_block_t                   block_p1;
  ftq_block_t                   block_p2;
  ftq_block_t                   block_p3;
  logic                         sequential_p1;

  // Only the P1 and P2 overrides honour the flag, so nothing reads this copy yet
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         sequential_p2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stall everything while P3 waits for the FTQ
  logic                         pipeline_advance;

  assign pipeline_advance = !valid_p3 || ftq_bpu_ready;

  // Form the sequential block
  logic       [PC_WIDTH-1:0] window_end_p0;
  ftq_block_t                block_p0;

  assign window_end_p0 = {
    pc_p0[PC_WIDTH-1:WINDOW_OFFSET_WIDTH] + 1'b1, {WINDOW_OFFSET_WIDTH{1'b0}}
  };

  always_comb begin
    block_p0              = '0;
    block_p0.start_pc     = pc_p0;
    block_p0.end_pc       = window_end_p0;
    block_p0.end_kind     = END_WINDOW;
    block_p0.end_cfi      = CFI_NONE;
    block_p0.next_pc      = window_end_p0;
    block_p0.retry        = retry_p0;
    block_p0.target_fault = target_fault_p0;
  end

  // Select the next P0 state
  logic                         load_p0;
  logic          [PC_WIDTH-1:0] pc_next_p0;
  logic                         retry_next_p0;
  logic                         sequential_next_p0;
  target_fault_e                target_fault_next_p0;

  always_comb begin
    load_p0              = 1'b1;
    pc_next_p0           = window_end_p0;
    retry_next_p0        = 1'b0;
    sequential_next_p0   = 1'b0;
    target_fault_next_p0 = TARGET_FAULT_NONE;
    if (ftq_bpu_restart_valid) begin
      pc_next_p0           = ftq_bpu_restart.pc;
      retry_next_p0        = ftq_bpu_restart.retry;
      sequential_next_p0   = ftq_bpu_restart.sequential;
      target_fault_next_p0 = ftq_bpu_restart.target_fault;
    end else if (!valid_p0) begin
      pc_next_p0 = soc_bpu_boot_pc;
    end else begin
      load_p0 = pipeline_advance;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p0        <= 1'b0;
      pc_p0           <= '0;
      retry_p0        <= 1'b0;
      sequential_p0   <= 1'b0;
      target_fault_p0 <= TARGET_FAULT_NONE;
    end else if (load_p0) begin
      valid_p0        <= 1'b1;
      pc_p0           <= pc_next_p0;
      retry_p0        <= retry_next_p0;
      sequential_p0   <= sequential_next_p0;
      target_fault_p0 <= target_fault_next_p0;
    end
  end

  // Clear the stage valids on a restart
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (ftq_bpu_restart_valid) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else if (pipeline_advance) begin
      valid_p1 <= valid_p0;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
    end
  end

  // Move the stage contents
  always_ff @(posedge clk) begin
    if (pipeline_advance) begin
      block_p1      <= block_p0;
      sequential_p1 <= sequential_p0;
      block_p2      <= block_p1;
      sequential_p2 <= sequential_p1;
      block_p3      <= block_p2;
    end
  end

  assign bpu_ftq_write_valid_p3 = valid_p3;
  assign bpu_ftq_block_p3       = block_p3;

endmodule
