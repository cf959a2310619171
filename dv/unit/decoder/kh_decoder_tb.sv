// Decoder lane unit testbench

module tb;
  import kh_pkg::*;
  import kh_ref_pkg::*;

  localparam logic [PC_WIDTH-1:0] LANE_PC = 40'h00_8000_0000;
  localparam int unsigned CASES_PER_NAME = 3;

  int unsigned valid_words = 200000;
  int unsigned flipped_words = 100000;
  int unsigned random_words = 200000;
  int unsigned sweep_repeats = 2;

  int unsigned checks;
  int unsigned failures;
  int unsigned cases_by_name[string];
  int unsigned failures_by_name[string];

  // Lane under test
  logic [31:0]   lane_bits;
  logic [15:0]   compressed_inst;
  logic [31:0]   expanded_inst;
  logic          expand_illegal;
  logic [31:0]   decoder_inst;
  logic          decoder_illegal;
  uop_op_e       decoder_op;
  logic [4:0]    decoder_fn;
  logic          decoder_word;
  logic          decoder_use_imm;
  uop_reg_t      decoder_rd;
  uop_reg_t      decoder_rs1;
  uop_reg_t      decoder_rs2;
  uop_reg_t      decoder_rs3;
  logic [31:0]   decoder_imm;
  cfi_kind_e     decoder_cfi;

  assign compressed_inst = lane_bits[15:0];
  assign decoder_inst = (lane_bits[1:0] != 2'b11) ? expanded_inst : lane_bits;

  kh_rvc_expand expander (
      .compressed_inst(compressed_inst),
      .expanded_inst  (expanded_inst),
      .illegal        (expand_illegal)
  );

  kh_decoder decoder (
      .inst   (decoder_inst),
      .illegal(decoder_illegal),
      .op     (decoder_op),
      .fn     (decoder_fn),
      .word   (decoder_word),
      .use_imm(decoder_use_imm),
      .rd     (decoder_rd),
      .rs1    (decoder_rs1),
      .rs2    (decoder_rs2),
      .rs3    (decoder_rs3),
      .imm    (decoder_imm),
      .cfi    (decoder_cfi)
  );

  function automatic string uop_text(input bit illegal, input uop_t uop);
    if (illegal) return "illegal";
    return $sformatf("inst=%h op=%0d fn=%0d word=%b use_imm=%b rd=%s rs1=%s rs2=%s rs3=%s imm=%h cfi=%0d",
                     uop.inst, uop.op, uop.fn, uop.word, uop.use_imm, reg_text(uop.rd), reg_text(uop.rs1),
                     reg_text(uop.rs2), reg_text(uop.rs3), uop.imm, uop.cfi);
  endfunction

  // Drive one encoding and compare the lane with the reference decode
  task automatic check(input logic [31:0] bits);
    uop_t expected;
    uop_t seen;
    bit expected_illegal;
    logic seen_illegal;
    bit compressed;
    bit match;
    string name;

    lane_bits = bits;
    #1;
    compressed = (bits[1:0] != 2'b11);
    if (compressed) bits = {16'b0, bits[15:0]};
    expected = decode(LANE_PC, bits);
    expected_illegal = expected.trap;
    seen_illegal = compressed ? (expand_illegal | decoder_illegal) : decoder_illegal;

    seen = '0;
    seen.inst = decoder_inst;
    seen.op = decoder_op;
    seen.fn = decoder_fn;
    seen.word = decoder_word;
    seen.use_imm = decoder_use_imm;
    seen.rd = decoder_rd;
    seen.rs1 = decoder_rs1;
    seen.rs2 = decoder_rs2;
    seen.rs3 = decoder_rs3;
    seen.imm = decoder_imm;
    seen.cfi = decoder_cfi;

    if (expected_illegal) begin
      match = (seen_illegal === 1'b1);
    end else begin
      match = (seen_illegal === 1'b0) && (seen.inst === expected.inst) && (seen.op === expected.op) &&
              (seen.fn === expected.fn) && (seen.word === expected.word) &&
              (seen.use_imm === expected.use_imm) && (seen.rd === expected.rd) &&
              (seen.rs1 === expected.rs1) && (seen.rs2 === expected.rs2) && (seen.rs3 === expected.rs3) &&
              (seen.imm === expected.imm) && (seen.cfi === expected.cfi);
    end
    checks++;
    if (match) return;

    failures++;
    name = instruction_name(bits);
    if (!failures_by_name.exists(name)) failures_by_name[name] = 0;
    failures_by_name[name]++;
    if (failures_by_name[name] <= CASES_PER_NAME) begin
      $display("MISMATCH %s bits=%s", name, compressed ? $sformatf("%h", bits[15:0]) : $sformatf("%h", bits));
      $display("  expected %s", uop_text(expected_illegal, expected));
      $display("  seen     %s", (seen_illegal !== 1'b0) ? $sformatf("illegal=%b", seen_illegal) :
                                uop_text(0, seen));
    end
  endtask

  // Fill the free bits of a random opcode table row
  function automatic logic [31:0] random_valid_word();
    int unsigned row;
    row = $urandom_range(rules32.size() - 1);
    return rules32[row].match | ($urandom() & ~rules32[row].mask);
  endfunction

  initial begin
    logic [31:0] word;
    int unsigned start;

    void'($value$plusargs("valid_words=%d", valid_words));
    void'($value$plusargs("flipped_words=%d", flipped_words));
    void'($value$plusargs("random_words=%d", random_words));
    void'($value$plusargs("sweep_repeats=%d", sweep_repeats));
    world_reset();
    build_tables();
    checks = 0;
    failures = 0;

    // Sweep every compressed encoding
    start = failures;
    for (int half = 0; half < 65536; half++) begin
      if (half[1:0] == 2'b11) continue;
      check(32'(half));
    end
    $display("compressed sweep: %0d encodings, %0d mismatches", checks, failures - start);

    // Sweep opcode, funct3 and funct7 with random register fields
    start = failures;
    for (int repeat_index = 0; repeat_index < sweep_repeats; repeat_index++) begin
      for (int opcode = 0; opcode < 32; opcode++) begin
        for (int funct3 = 0; funct3 < 8; funct3++) begin
          for (int funct7 = 0; funct7 < 128; funct7++) begin
            word = $urandom();
            word[6:0] = {opcode[4:0], 2'b11};
            word[14:12] = funct3[2:0];
            word[31:25] = funct7[6:0];
            check(word);
          end
        end
      end
    end
    $display("opcode, funct3 and funct7 sweep: %0d mismatches", failures - start);

    // Sweep OP-FP funct7, rs2 and funct3
    start = failures;
    for (int funct7 = 0; funct7 < 128; funct7++) begin
      for (int rs2 = 0; rs2 < 32; rs2++) begin
        for (int funct3 = 0; funct3 < 8; funct3++) begin
          word = $urandom();
          word[6:0] = 7'b1010011;
          word[14:12] = funct3[2:0];
          word[24:20] = rs2[4:0];
          word[31:25] = funct7[6:0];
          check(word);
        end
      end
    end
    $display("OP-FP sweep: %0d mismatches", failures - start);

    // Sweep the SYSTEM encodings with zero register fields
    start = failures;
    for (int funct12 = 0; funct12 < 4096; funct12++) begin
      for (int funct3 = 0; funct3 < 8; funct3++) begin
        check({funct12[11:0], 5'd0, funct3[2:0], 5'd0, 7'b1110011});
      end
    end
    $display("SYSTEM sweep: %0d mismatches", failures - start);

    // Random words from the opcode table
    start = failures;
    for (int unsigned i = 0; i < valid_words; i++) check(random_valid_word());
    $display("table words: %0d, %0d mismatches", valid_words, failures - start);

    // Table words with one or two bits flipped
    start = failures;
    for (int unsigned i = 0; i < flipped_words; i++) begin
      word = random_valid_word();
      word[$urandom_range(31, 2)] ^= 1'b1;
      if ($urandom_range(1) != 0) word[$urandom_range(31, 2)] ^= 1'b1;
      check(word);
    end
    $display("flipped words: %0d, %0d mismatches", flipped_words, failures - start);

    // Fully random 32-bit words
    start = failures;
    for (int unsigned i = 0; i < random_words; i++) begin
      word = $urandom();
      word[1:0] = 2'b11;
      check(word);
    end
    $display("random words: %0d, %0d mismatches", random_words, failures - start);

    // Mismatches by instruction
    foreach (failures_by_name[name]) $display("  %s: %0d mismatches", name, failures_by_name[name]);
    $display("%0d checks, %0d mismatches", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("decoder lane mismatches: %0d", failures);
    end
    $finish;
  end

endmodule
