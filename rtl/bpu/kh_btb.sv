// Main BTB

module kh_btb
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

  // Miss and refuse writes until the arrays are built
  assign btb_bpu_ways_p1      = '0;
  assign btb_bpu_update_ready = 1'b0;

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, bpu_btb_lookup_valid_p0, bpu_btb_lookup_pc_p0,
                           bpu_btb_hold_p1, bpu_btb_update_valid, bpu_btb_update};

endmodule
