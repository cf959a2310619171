// Micro BTB

module kh_ubtb
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup in P0
    input  logic                       bpu_ubtb_lookup_valid_p0,
    input  logic        [PC_WIDTH-1:0] bpu_ubtb_lookup_pc_p0,
    output ubtb_guess_t                ubtb_bpu_guess_p0,

    // Write from P3
    input logic        bpu_ubtb_write_valid_p3,
    input ubtb_write_t bpu_ubtb_write_p3
);

  // Miss until the entries are built
  assign ubtb_bpu_guess_p0 = '0;

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, bpu_ubtb_lookup_valid_p0, bpu_ubtb_lookup_pc_p0,
                           bpu_ubtb_write_valid_p3, bpu_ubtb_write_p3};

endmodule
