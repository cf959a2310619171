// Return stack

module kh_ras
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Top of stack and pointer before the P2 block's update
    output ras_checkpoint_t ras_bpu_checkpoint_p2,

    // Update by the P2 block
    input logic                bpu_ras_update_valid_p2,
    input logic                bpu_ras_push_p2,
    input logic                bpu_ras_pop_p2,
    input logic [PC_WIDTH-1:0] bpu_ras_push_address_p2,

    // Repair with a restart
    input logic        bpu_ras_repair_valid,
    input ras_repair_t bpu_ras_repair
);

  // Empty until the stack is built
  assign ras_bpu_checkpoint_p2 = '0;

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, bpu_ras_update_valid_p2, bpu_ras_push_p2, bpu_ras_pop_p2,
                           bpu_ras_push_address_p2, bpu_ras_repair_valid, bpu_ras_repair};

endmodule
