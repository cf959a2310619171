// Error codes for arrays

package kh_ecc_pkg;

  // Even parity over any vector
  let even_parity(bits) = ^(bits);

  // Column numbering of the Hamming codes
  function automatic int unsigned floor_log2(int unsigned value);
    return $clog2(value + 1) - 1;
  endfunction

  // The columns of data bits skip the powers of two, which belong to the check bits. This closed
  // form gives the index-th such value (3, 5, 6, 7, 9, ...) without a search loop, which keeps
  // synthesis from unrolling one per bit.
  function automatic int unsigned hamming_column(int unsigned index);
    return index + 2 + floor_log2(index + 2 + floor_log2(index + 2));
  endfunction

  // Fewest Hamming check bits for a data width
  function automatic int unsigned hamming_width(int unsigned data_width);
    int unsigned width;
    width = 2;
    while ((2 ** width) - width - 1 < data_width) begin
      width++;
    end
    return width;
  endfunction

  // SECDED (64,57) layout
  localparam int unsigned SECDED_DATA_WIDTH = 57;
  localparam int unsigned SECDED_HAMMING_WIDTH = 6;
  localparam int unsigned SECDED_CODE_WIDTH = 64;
  localparam int unsigned SECDED_HAMMING_LSB = SECDED_DATA_WIDTH;

  typedef logic [SECDED_DATA_WIDTH-1:0] secded_data_t;
  typedef logic [SECDED_CODE_WIDTH-1:0] secded_code_t;
  typedef logic [SECDED_HAMMING_WIDTH-1:0] secded_syndrome_t;

  typedef struct packed {
    secded_data_t data;
    logic         corrected;
    logic         uncorrectable;
  } secded_result_t;

  // Hamming checks over the data bits
  function automatic secded_syndrome_t secded_hamming(secded_data_t data);
    secded_syndrome_t hamming;
    hamming = '0;
    for (int unsigned index = 0; index < SECDED_DATA_WIDTH; index++) begin
      hamming ^= secded_syndrome_t'(hamming_column(index)) & {SECDED_HAMMING_WIDTH{data[index]}};
    end
    return hamming;
  endfunction

  function automatic secded_code_t secded_encode(secded_data_t data);
    secded_syndrome_t hamming;
    hamming = secded_hamming(data);
    return {even_parity({hamming, data}), hamming, data};
  endfunction

  // A parity error with any syndrome is taken as one flipped bit, because all 63 nonzero syndromes
  // name a bit of the code.
  function automatic secded_result_t secded_decode(secded_code_t code);
    secded_result_t   result;
    secded_syndrome_t syndrome;
    logic             parity_error;

    syndrome = secded_hamming(code[SECDED_DATA_WIDTH-1:0]) ^
        code[SECDED_HAMMING_LSB+:SECDED_HAMMING_WIDTH];
    parity_error = even_parity(code);

    // Flip the data bit that the syndrome names
    result.data = code[SECDED_DATA_WIDTH-1:0];
    for (int unsigned index = 0; index < SECDED_DATA_WIDTH; index++) begin
      if (parity_error && syndrome == secded_syndrome_t'(hamming_column(index))) begin
        result.data[index] = !code[index];
      end
    end

    result.corrected = parity_error;
    result.uncorrectable = !parity_error && (syndrome != '0);
    return result;
  endfunction

  // Interleaved detection code
  localparam int unsigned INTERLEAVE_GROUPS = 8;
  localparam int unsigned INTERLEAVE_MAX_DATA_WIDTH = 1024;

  function automatic int unsigned interleave_hamming_width(int unsigned data_width);
    return hamming_width((data_width + INTERLEAVE_GROUPS - 1) / INTERLEAVE_GROUPS);
  endfunction

  function automatic int unsigned interleave_check_width(int unsigned data_width);
    return INTERLEAVE_GROUPS * (interleave_hamming_width(data_width) + 1);
  endfunction

  localparam int unsigned INTERLEAVE_MAX_GROUP_WIDTH = INTERLEAVE_MAX_DATA_WIDTH / INTERLEAVE_GROUPS;
  localparam int unsigned INTERLEAVE_MAX_HAMMING_WIDTH = interleave_hamming_width(
      INTERLEAVE_MAX_DATA_WIDTH
  );
  localparam int unsigned INTERLEAVE_MAX_CHECK_WIDTH = interleave_check_width(
      INTERLEAVE_MAX_DATA_WIDTH
  );

  typedef logic [INTERLEAVE_MAX_DATA_WIDTH-1:0] interleave_data_t;
  typedef logic [INTERLEAVE_MAX_CHECK_WIDTH-1:0] interleave_check_t;
  typedef logic [INTERLEAVE_MAX_HAMMING_WIDTH-1:0] interleave_hamming_t;
  typedef logic [INTERLEAVE_GROUPS-1:0] interleave_flags_t;

  // The code word is {check, data}, and its bit j belongs to group j modulo 8, check bits included,
  // so a burst of up to 24 bits puts at most three in any group. Each group carries an extended
  // Hamming code (distance 4) used only to detect. Row r of a group sits at the r-th check bit of
  // that group, and the row after its Hamming rows is the group's overall parity. The functions
  // take data and check bits zero-extended to the maximum widths. data_width must be a constant.
  function automatic int unsigned interleave_check_index(int unsigned data_width,
                                                         int unsigned group, int unsigned row);
    return (INTERLEAVE_GROUPS * row)
        + ((group + INTERLEAVE_GROUPS - (data_width % INTERLEAVE_GROUPS)) % INTERLEAVE_GROUPS);
  endfunction

  // Hamming rows of one group over the data bits
  function automatic interleave_hamming_t interleave_group_hamming(
      interleave_data_t data, int unsigned data_width, int unsigned group);
    interleave_hamming_t hamming;
    hamming = '0;
    for (int unsigned index = 0; index < INTERLEAVE_MAX_GROUP_WIDTH; index++) begin
      if (index * INTERLEAVE_GROUPS + group < data_width) begin
        hamming ^= interleave_hamming_t'(hamming_column(index)) &
            {INTERLEAVE_MAX_HAMMING_WIDTH{data[index*INTERLEAVE_GROUPS+group]}};
      end
    end
    return hamming;
  endfunction

  function automatic interleave_check_t interleave_encode(interleave_data_t data,
                                                          int unsigned data_width);
    interleave_check_t   check;
    interleave_hamming_t hamming;
    int unsigned         rows;
    logic                parity;

    check = '0;
    rows  = interleave_hamming_width(data_width);
    for (int unsigned group = 0; group < INTERLEAVE_GROUPS; group++) begin
      hamming = interleave_group_hamming(data, data_width, group);

      // Place the Hamming rows and sum them into the parity
      parity  = 1'b0;
      for (int unsigned row = 0; row < INTERLEAVE_MAX_HAMMING_WIDTH; row++) begin
        if (row < rows) begin
          check[interleave_check_index(data_width, group, row)] = hamming[row];
          parity ^= hamming[row];
        end
      end

      // Sum the data bits of the group
      for (int unsigned index = 0; index < INTERLEAVE_MAX_GROUP_WIDTH; index++) begin
        if (index * INTERLEAVE_GROUPS + group < data_width) begin
          parity ^= data[index*INTERLEAVE_GROUPS+group];
        end
      end
      check[interleave_check_index(data_width, group, rows)] = parity;
    end
    return check;
  endfunction

  // A set flag marks a group with a nonzero syndrome or a parity error
  function automatic interleave_flags_t interleave_check(
      interleave_data_t data, interleave_check_t check, int unsigned data_width);
    interleave_check_t expected;
    interleave_flags_t flags;

    expected = interleave_encode(data, data_width);
    flags = '0;
    for (int unsigned index = 0; index < INTERLEAVE_MAX_CHECK_WIDTH; index++) begin
      if (index < interleave_check_width(data_width)) begin
        flags[(data_width+index)%INTERLEAVE_GROUPS] |= expected[index] ^ check[index];
      end
    end
    return flags;
  endfunction

  // Micro-op cache line code
  localparam int unsigned LINE_DATA_WIDTH = 512;
  localparam int unsigned LINE_CHECK_WIDTH = interleave_check_width(LINE_DATA_WIDTH);

  typedef logic [LINE_DATA_WIDTH-1:0] line_data_t;
  typedef logic [LINE_CHECK_WIDTH-1:0] line_check_t;

  function automatic line_check_t line_encode(line_data_t data);
    return line_check_t'(interleave_encode(interleave_data_t'(data), LINE_DATA_WIDTH));
  endfunction

  function automatic interleave_flags_t line_check(line_data_t data, line_check_t check);
    return interleave_check(interleave_data_t'(data), interleave_check_t'(check), LINE_DATA_WIDTH);
  endfunction

endpackage
