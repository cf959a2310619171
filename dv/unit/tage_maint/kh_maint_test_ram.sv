// Behavioural one-port RAM for the maintenance tests

module kh_maint_test_ram #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write_enable,
    input  logic [ADDRESS_WIDTH-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  logic [WIDTH-1:0] storage[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) word |= WIDTH'($urandom) << lsb;
    return word;
  endfunction

  initial begin
    for (int unsigned row = 0; row < DEPTH; row++) storage[row] = random_word();
  end

  // Read data after a write is not given, so it turns to random bits as in the macro model
  always @(posedge clk) begin
    if (enable === 1'b1 && write_enable === 1'b0) begin
      read_data <= storage[address];
    end else if (enable === 1'b1 && write_enable === 1'b1) begin
      storage[address] <= write_data;
      read_data <= random_word();
    end else if (enable !== 1'b0) begin
      $error("%m: access with an unknown enable");
    end
  end

  function automatic logic [WIDTH-1:0] peek(int unsigned row);
    return storage[row];
  endfunction

  function automatic void flip_bit(int unsigned row, int unsigned bit_index);
    storage[row][bit_index] = !storage[row][bit_index];
  endfunction

endmodule
