// Macro model storage

interface kh_ram_storage_if #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
);

  typedef logic [WIDTH-1:0] word_t;

  word_t memory[DEPTH];
  word_t stuck_mask[DEPTH];
  word_t stuck_value[DEPTH];

  // Fill with seeded random words
  function automatic void fill_random(int unsigned seed);
    void'($urandom(seed));
    for (int unsigned row = 0; row < DEPTH; row++) begin
      memory[row] = '0;
      for (int unsigned lsb = 0; lsb < WIDTH; lsb += 32) memory[row] |= word_t'($urandom) << lsb;
      stuck_mask[row]  = '0;
      stuck_value[row] = '0;
    end
  endfunction

  // Write a row, keeping stuck bits
  function automatic void write_row(int unsigned row, word_t data);
    memory[row] = (data & ~stuck_mask[row]) | (stuck_value[row] & stuck_mask[row]);
  endfunction

  function automatic word_t peek(int unsigned row);
    return memory[row];
  endfunction

  function automatic void poke(int unsigned row, word_t data);
    write_row(row, data);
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

endinterface
