// Indirect target cache

module kh_itc
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup launched in P0, result in P2
    input  logic                       bpu_itc_lookup_valid_p0,
    input  logic        [PC_WIDTH-1:0] bpu_itc_lookup_pc_p0,
    input  ghist_t                     bpu_itc_lookup_ghist_p0,
    input  logic                       bpu_itc_hold_p1,
    input  logic                       bpu_itc_advance_p1,
    output itc_result_t                itc_bpu_result_p2,

    // Training write
    input  logic        bpu_itc_update_valid,
    input  itc_update_t bpu_itc_update,
    output logic        itc_bpu_update_ready
);

  // Miss and refuse writes until the array is built
  assign itc_bpu_result_p2    = '0;
  assign itc_bpu_update_ready = 1'b0;

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, bpu_itc_lookup_valid_p0, bpu_itc_lookup_pc_p0,
                           bpu_itc_lookup_ghist_p0, bpu_itc_hold_p1, bpu_itc_advance_p1,
                           bpu_itc_update_valid, bpu_itc_update};

endmodule
