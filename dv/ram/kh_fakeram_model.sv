// One-port macro model

module kh_fakeram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [ADDRESS_WIDTH-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  kh_ram_storage_if #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) storage ();

  initial storage.fill_random(kh_ram_sim_pkg::instance_seed($sformatf("%m")));

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) word |= WIDTH'($urandom) << lsb;
    return word;
  endfunction

  // Read data after a write is not given for the macro, so it turns to random bits here
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= storage.peek(32'(addr_in));
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      storage.write_row(32'(addr_in), wd_in);
      rd_out <= random_word();
    end else if (ce_in !== 1'b0) begin
      $warning("%m: access with unknown enable, write enable or address");
      rd_out <= 'x;
    end
  end

endmodule
