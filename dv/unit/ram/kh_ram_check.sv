// RAM wrapper check for one shape

module kh_ram_check #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 2000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned failures
);

  localparam int unsigned ADDRESS_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned REPORT_LIMIT = 10;

  typedef logic [WIDTH-1:0] word_t;

  logic                      enable;
  logic                      write_enable;
  logic  [ADDRESS_WIDTH-1:0] address;
  word_t                     write_data;
  word_t                     read_data;

  word_t                     reference    [DEPTH];

  kh_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  function automatic void fail(string message);
    failures++;
    if (failures <= REPORT_LIMIT) $error("%0d x %0d: %s", DEPTH, WIDTH, message);
  endfunction

  function automatic word_t random_word();
    word_t word = '0;
    for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) word |= WIDTH'($urandom) << lsb;
    return word;
  endfunction

  // Drive one access and wait for its edge; the next access or idle() replaces it
  task automatic access (bit write, int unsigned row, word_t data);
    enable <= 1'b1;
    write_enable <= write;
    address <= ADDRESS_WIDTH'(row);
    write_data <= data;
    @(posedge clk);
    if (write) reference[row] = data;
  endtask

  task automatic write_row(int unsigned row, word_t data);
    access (1'b1, row, data);
  endtask

  task automatic read_row(int unsigned row, string kind);
    access (1'b0, row, random_word());
    #1;
    if (read_data !== reference[row]) begin
      fail($sformatf("%s read of row %0d gave %h, expected %h", kind, row, read_data, reference[row]
           ));
    end
  endtask

  task automatic idle(int unsigned cycles);
    enable <= 1'b0;
    write_enable <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    int unsigned row;
    int unsigned column;
    int unsigned nonzero;
    word_t       held;
    bit          value;

    done = 1'b0;
    failures = 0;
    enable = 1'b0;
    write_enable = 1'b0;
    address = '0;
    write_data = '0;
    @(posedge clk);

    // Start from the random contents
    nonzero = 0;
    for (row = 0; row < DEPTH; row++) begin
      reference[row] = u_ram.peek(row);
      if ($isunknown(reference[row])) fail($sformatf("row %0d starts unknown", row));
      if (reference[row] != '0) nonzero++;
    end
    if (nonzero == 0) fail("contents start all zero");
    for (row = 0; row < DEPTH; row += 1 + DEPTH / 16) read_row(row, "initial");

    // Fill and read back every row
    for (row = 0; row < DEPTH; row++) write_row(row, random_word());
    for (row = 0; row < DEPTH; row++) read_row(row, "fill");

    // Read data holds through idle cycles
    read_row(DEPTH - 1, "hold");
    held = read_data;
    idle(3);
    if (read_data !== held) fail("read data changed in idle cycles");

    // Random traffic with back-to-back accesses
    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      row = $urandom_range(DEPTH - 1);
      case ($urandom_range(
          3
      ))
        0: write_row(row, random_word());
        1: idle(1);
        default: read_row(row, "random");
      endcase
    end

    // Flip a bit
    repeat (20) begin
      row = $urandom_range(DEPTH - 1);
      column = $urandom_range(WIDTH - 1);
      u_ram.flip_bit(row, column);
      reference[row][column] = !reference[row][column];
      if (u_ram.peek(row) !== reference[row]) fail($sformatf("peek after flip of row %0d", row));
      read_row(row, "flipped");
    end

    // Stick a bit through writes, then release it
    repeat (20) begin
      row = $urandom_range(DEPTH - 1);
      column = $urandom_range(WIDTH - 1);
      value = $urandom_range(1);
      u_ram.stick_bit(row, column, value);
      reference[row][column] = value;
      read_row(row, "stuck");
      held = random_word();
      held[column] = !value;
      write_row(row, held);
      reference[row][column] = value;
      read_row(row, "stuck after write");
      u_ram.poke(row, held);
      if (u_ram.peek(row) !== reference[row])
        fail($sformatf("poke overrode stuck bit in row %0d", row));
      u_ram.release_bit(row, column);
      write_row(row, held);
      read_row(row, "released");
    end

    // Poke whole rows
    repeat (20) begin
      row  = $urandom_range(DEPTH - 1);
      held = random_word();
      u_ram.poke(row, held);
      reference[row] = held;
      read_row(row, "poked");
    end

    idle(1);
    $display("ram %0d x %0d: done, %0d failures", DEPTH, WIDTH, failures);
    done = 1'b1;
  end

endmodule
