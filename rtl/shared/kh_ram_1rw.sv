// One-port RAM wrapper

module kh_ram_1rw #(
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

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned SHAPES = 15;

  // Macro shapes of the PDK
  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      14: return 64;
      default: return 1;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      14: return 22;
      default: return 1;
    endcase
  endfunction

  // Footprint in square microns with the 2 um placement halo on every side
  function automatic int unsigned shape_footprint(int unsigned shape);
    case (shape)
      0: return 3278;
      1: return 1892;
      2: return 4151;
      3: return 569;
      4: return 595;
      5: return 530;
      6: return 145;
      7: return 171;
      8: return 186;
      9: return 1823;
      10: return 953;
      11: return 153;
      12: return 376;
      13: return 142;
      14: return 150;
      default: return 0;
    endcase
  endfunction

  // Pick the smallest footprint, then the fewest macros
  function automatic int unsigned best_shape();
    int unsigned best_footprint;
    int unsigned best_count;
    int unsigned best;
    int unsigned footprint;
    int unsigned count;

    best_footprint = '1;
    best_count = '1;
    best = 0;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      count = ((DEPTH + shape_depth(shape) - 1) / shape_depth(shape)) *
          ((WIDTH + shape_width(shape) - 1) / shape_width(shape));
      footprint = count * shape_footprint(shape);
      if (footprint < best_footprint || (footprint == best_footprint && count < best_count)) begin
        best_footprint = footprint;
        best_count = count;
        best = shape;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_storage
    localparam int unsigned SHAPE = best_shape();
    localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
    localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
    localparam int unsigned MACRO_ADDRESS_WIDTH = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [       PADDED_WIDTH-1:0]                   padded_write_data;
    logic [               ROWS-1:0][PADDED_WIDTH-1:0] bank_read_data;
    logic [       PADDED_WIDTH-1:0]                   padded_read_data;
    logic [MACRO_ADDRESS_WIDTH-1:0]                   macro_address;
    logic [               ROWS-1:0]                   bank_select;

    assign padded_write_data = PADDED_WIDTH'(write_data);

    // Split the address into bank and macro row
    if (ROWS == 1) begin : g_one_bank
      assign macro_address = MACRO_ADDRESS_WIDTH'(address);
      assign bank_select = 1'b1;
      assign padded_read_data = bank_read_data[0];
    end else begin : g_banks
      localparam int unsigned BANK_WIDTH = ADDRESS_WIDTH - MACRO_ADDRESS_WIDTH;

      logic [BANK_WIDTH-1:0] bank;
      logic [BANK_WIDTH-1:0] read_bank_q;

      assign macro_address = address[MACRO_ADDRESS_WIDTH-1:0];
      assign bank = address[ADDRESS_WIDTH-1:MACRO_ADDRESS_WIDTH];
      for (genvar row = 0; row < ROWS; row++) begin : g_select
        assign bank_select[row] = bank == BANK_WIDTH'(row);
      end

      // Remember the bank of the read for the output select
      always_ff @(posedge clk) begin
        if (enable && !write_enable) read_bank_q <= bank;
      end
      assign padded_read_data = bank_read_data[read_bank_q];
    end

    assign read_data = padded_read_data[WIDTH-1:0];

    // Leave the padding columns of the last macro unread
    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_padding;

      assign unused_padding = ^padded_read_data[PADDED_WIDTH-1:WIDTH];
    end

`ifndef SYNTHESIS
    // Backdoor access to the macro models
    virtual kh_ram_storage_if #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(MACRO_WIDTH)
    ) tiles[ROWS*COLUMNS];
`endif

    // Tile the macros
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic macro_enable;
        assign macro_enable = enable && bank_select[row];

        case (SHAPE)
          0: begin : g_macro
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_macro
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_macro
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          8: begin : g_macro
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          9: begin : g_macro
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          10: begin : g_macro
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          11: begin : g_macro
            fakeram_32x46 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          12: begin : g_macro
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          13: begin : g_macro
            fakeram_64x20 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          14: begin : g_macro
            fakeram_64x22 u_macro (
                .clk    (clk),
                .ce_in  (macro_enable),
                .we_in  (write_enable),
                .addr_in(macro_address),
                .wd_in  (padded_write_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase

`ifndef SYNTHESIS
        initial tiles[row*COLUMNS+column] = g_macro.u_macro.u_model.storage;
`endif
      end
    end

`ifndef SYNTHESIS
    function automatic int unsigned tile(int unsigned row, int unsigned column);
      return (row / MACRO_DEPTH) * COLUMNS + column / MACRO_WIDTH;
    endfunction

    function automatic logic [WIDTH-1:0] peek(int unsigned row);
      logic        [PADDED_WIDTH-1:0] word;
      int unsigned                    first;
      first = tile(row, 0);
      for (int unsigned column = 0; column < COLUMNS; column++) begin
        word[column*MACRO_WIDTH+:MACRO_WIDTH] = tiles[first+column].peek(row % MACRO_DEPTH);
      end
      return word[WIDTH-1:0];
    endfunction

    function automatic void poke(int unsigned row, logic [WIDTH-1:0] data);
      logic        [PADDED_WIDTH-1:0] word;
      int unsigned                    first;
      word  = PADDED_WIDTH'(data);
      first = tile(row, 0);
      for (int unsigned column = 0; column < COLUMNS; column++) begin
        tiles[first+column].poke(row % MACRO_DEPTH, word[column*MACRO_WIDTH+:MACRO_WIDTH]);
      end
    endfunction

    function automatic void flip_bit(int unsigned row, int unsigned column);
      tiles[tile(row, column)].flip_bit(row % MACRO_DEPTH, column % MACRO_WIDTH);
    endfunction

    function automatic void stick_bit(int unsigned row, int unsigned column, bit value);
      tiles[tile(row, column)].stick_bit(row % MACRO_DEPTH, column % MACRO_WIDTH, value);
    endfunction

    function automatic void release_bit(int unsigned row, int unsigned column);
      tiles[tile(row, column)].release_bit(row % MACRO_DEPTH, column % MACRO_WIDTH);
    endfunction
`endif

  end else begin : g_storage
    logic [WIDTH-1:0] memory[DEPTH];
    logic [WIDTH-1:0] stored_data;

`ifdef SYNTHESIS
    assign stored_data = write_data;
`else
    // Stuck bits hold through every write
    logic [WIDTH-1:0] stuck_mask [DEPTH];
    logic [WIDTH-1:0] stuck_value[DEPTH];

    assign stored_data = (write_data & ~stuck_mask[address]) |
        (stuck_value[address] & stuck_mask[address]);
`endif

    // The array is written with a plain always block, because the backdoor writes it too
    always @(posedge clk) begin
      if (enable && write_enable) memory[address] <= stored_data;
    end

    always_ff @(posedge clk) begin
      if (enable && !write_enable) read_data <= memory[address];
    end

`ifndef SYNTHESIS
    // Start with random contents
    initial begin
      void'($urandom(kh_ram_sim_pkg::instance_seed($sformatf("%m"))));
      for (int unsigned row = 0; row < DEPTH; row++) begin
        memory[row] = '0;
        for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) memory[row] |= WIDTH'($urandom) << lsb;
        stuck_mask[row]  = '0;
        stuck_value[row] = '0;
      end
    end

    function automatic logic [WIDTH-1:0] peek(int unsigned row);
      return memory[row];
    endfunction

    function automatic void poke(int unsigned row, logic [WIDTH-1:0] data);
      memory[row] = (data & ~stuck_mask[row]) | (stuck_value[row] & stuck_mask[row]);
    endfunction

    function automatic void flip_bit(int unsigned row, int unsigned column);
      memory[row][column] = !memory[row][column];
    endfunction

    function automatic void stick_bit(int unsigned row, int unsigned column, bit value);
      stuck_mask[row][column] = 1'b1;
      stuck_value[row][column] = value;
      memory[row][column] = value;
    endfunction

    function automatic void release_bit(int unsigned row, int unsigned column);
      stuck_mask[row][column] = 1'b0;
    endfunction
`endif
  end

`ifndef SYNTHESIS
  // Backdoor hooks
  function automatic bit in_range(int unsigned row, int unsigned column);
    if (row < DEPTH && column < WIDTH) return 1'b1;
    $error("%m: backdoor access at row %0d bit %0d is outside %0d x %0d", row, column, DEPTH,
           WIDTH);
    return 1'b0;
  endfunction

  function automatic logic [WIDTH-1:0] peek(int unsigned row);
    if (!in_range(row, 0)) return 'x;
    return g_storage.peek(row);
  endfunction

  function automatic void poke(int unsigned row, logic [WIDTH-1:0] data);
    if (in_range(row, 0)) g_storage.poke(row, data);
  endfunction

  function automatic void flip_bit(int unsigned row, int unsigned column);
    if (in_range(row, column)) g_storage.flip_bit(row, column);
  endfunction

  function automatic void stick_bit(int unsigned row, int unsigned column, bit value);
    if (in_range(row, column)) g_storage.stick_bit(row, column, value);
  endfunction

  function automatic void release_bit(int unsigned row, int unsigned column);
    if (in_range(row, column)) g_storage.release_bit(row, column);
  endfunction
`endif

endmodule
