// Parallel prefix adder

module kh_prefix_adder #(
    parameter int unsigned WIDTH = 8
) (
    input  logic [WIDTH-1:0] left,
    input  logic [WIDTH-1:0] right,
    output logic [WIDTH-1:0] sum
);

  // Synthesis maps a plain + to a ripple chain on the paths that use this adder, so the carries are
  // written out as log2(WIDTH) levels of generate and propagate pairs.
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] carry_generate;

  assign half_sum = left ^ right;

  // Combine the generate and propagate pairs level by level
  always_comb begin
    logic        [WIDTH-1:0] carry_propagate;
    logic        [WIDTH-1:0] next_generate;
    logic        [WIDTH-1:0] next_propagate;
    int unsigned             span;

    carry_generate  = left & right;
    carry_propagate = half_sum;
    for (int unsigned level = 0; level < $clog2(WIDTH); level++) begin
      span           = 1 << level;
      next_generate  = carry_generate;
      next_propagate = carry_propagate;
      for (int unsigned bit_index = span; bit_index < WIDTH; bit_index++) begin
        next_generate[bit_index] = carry_generate[bit_index] |
            (carry_propagate[bit_index] & carry_generate[bit_index-span]);
        next_propagate[bit_index] = carry_propagate[bit_index] & carry_propagate[bit_index-span];
      end
      carry_generate  = next_generate;
      carry_propagate = next_propagate;
    end
  end

  // Add each carry into its bit
  assign sum = {half_sum[WIDTH-1:1] ^ carry_generate[WIDTH-2:0], half_sum[0]};

endmodule
