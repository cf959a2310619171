// Compressed instruction expander

module kh_rvc_expand (
    input  logic [15:0] compressed_inst,
    output logic [31:0] expanded_inst,
    output logic        illegal
);

  // Major opcodes of the expansions
  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPCODE_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPCODE_STORE = 7'b0100011;
  localparam logic [6:0] OPCODE_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPCODE_OP = 7'b0110011;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_OP_32 = 7'b0111011;
  localparam logic [6:0] OPCODE_BRANCH = 7'b1100011;
  localparam logic [6:0] OPCODE_JALR = 7'b1100111;
  localparam logic [6:0] OPCODE_JAL = 7'b1101111;
  localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;

  localparam logic [4:0] REG_ZERO = 5'd0;
  localparam logic [4:0] REG_RA = 5'd1;
  localparam logic [4:0] REG_SP = 5'd2;

  // Encode the 32-bit formats
  function automatic logic [31:0] encode_r(input logic [6:0] funct7, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3,
                                           input logic [4:0] rd, input logic [6:0] opcode);
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_i(input logic [11:0] imm, input logic [4:0] rs1,
                                           input logic [2:0] funct3, input logic [4:0] rd,
                                           input logic [6:0] opcode);
    return {imm, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_s(input logic [11:0] imm, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3,
                                           input logic [6:0] opcode);
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] encode_b(input logic [12:1] imm, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3);
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPCODE_BRANCH};
  endfunction

  function automatic logic [31:0] encode_j(input logic [20:1] imm, input logic [4:0] rd);
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPCODE_JAL};
  endfunction

  // Register fields
  logic [1:0] quadrant;
  logic [2:0] funct3;
  logic [4:0] rd_full;
  logic [4:0] rs2_full;
  logic [4:0] rd_short;
  logic [4:0] rs1_short;
  logic [4:0] rs2_short;

  assign quadrant  = compressed_inst[1:0];
  assign funct3    = compressed_inst[15:13];
  assign rd_full   = compressed_inst[11:7];
  assign rs2_full  = compressed_inst[6:2];
  assign rd_short  = {2'b01, compressed_inst[4:2]};
  assign rs1_short = {2'b01, compressed_inst[9:7]};
  assign rs2_short = {2'b01, compressed_inst[4:2]};

  // Immediates
  logic [ 9:0] imm_addi4spn;
  logic [ 6:0] imm_word_offset;
  logic [ 7:0] imm_double_offset;
  logic [11:0] imm_six;
  logic [11:0] imm_addi16sp;
  logic [19:0] imm_lui;
  logic [ 5:0] shift_amount;
  logic [20:1] imm_jump;
  logic [12:1] imm_branch;
  logic [ 7:0] imm_lwsp;
  logic [ 8:0] imm_ldsp;
  logic [ 7:0] imm_swsp;
  logic [ 8:0] imm_sdsp;

  assign imm_addi4spn = {
    compressed_inst[10:7], compressed_inst[12:11], compressed_inst[5], compressed_inst[6], 2'b00
  };
  assign imm_word_offset = {compressed_inst[5], compressed_inst[12:10], compressed_inst[6], 2'b00};
  assign imm_double_offset = {compressed_inst[6:5], compressed_inst[12:10], 3'b000};
  assign imm_six = {{6{compressed_inst[12]}}, compressed_inst[12], compressed_inst[6:2]};
  assign imm_addi16sp = {
    {2{compressed_inst[12]}},
    compressed_inst[12],
    compressed_inst[4:3],
    compressed_inst[5],
    compressed_inst[2],
    compressed_inst[6],
    4'b0000
  };
  assign imm_lui = {{14{compressed_inst[12]}}, compressed_inst[12], compressed_inst[6:2]};
  assign shift_amount = {compressed_inst[12], compressed_inst[6:2]};
  assign imm_jump = {
    {9{compressed_inst[12]}},
    compressed_inst[12],
    compressed_inst[8],
    compressed_inst[10:9],
    compressed_inst[6],
    compressed_inst[7],
    compressed_inst[2],
    compressed_inst[11],
    compressed_inst[5:3]
  };
  assign imm_branch = {
    {4{compressed_inst[12]}},
    compressed_inst[12],
    compressed_inst[6:5],
    compressed_inst[2],
    compressed_inst[11:10],
    compressed_inst[4:3]
  };
  assign imm_lwsp = {compressed_inst[3:2], compressed_inst[12], compressed_inst[6:4], 2'b00};
  assign imm_ldsp = {compressed_inst[4:2], compressed_inst[12], compressed_inst[6:5], 3'b000};
  assign imm_swsp = {compressed_inst[8:7], compressed_inst[12:9], 2'b00};
  assign imm_sdsp = {compressed_inst[9:7], compressed_inst[12:10], 3'b000};

  // Expand by quadrant and funct3
  always_comb begin
    expanded_inst = '0;
    illegal       = 1'b0;

    unique case (quadrant)
      2'b00: begin
        unique case (funct3)
          3'b000: begin
            expanded_inst =
                encode_i({2'b00, imm_addi4spn}, REG_SP, 3'b000, rd_short, OPCODE_OP_IMM);
            illegal = (imm_addi4spn == '0);
          end
          3'b001: begin
            expanded_inst =
                encode_i({4'b0000, imm_double_offset}, rs1_short, 3'b011, rd_short, OPCODE_LOAD_FP);
          end
          3'b010: begin
            expanded_inst =
                encode_i({5'b00000, imm_word_offset}, rs1_short, 3'b010, rd_short, OPCODE_LOAD);
          end
          3'b011: begin
            expanded_inst =
                encode_i({4'b0000, imm_double_offset}, rs1_short, 3'b011, rd_short, OPCODE_LOAD);
          end
          3'b101: begin
            expanded_inst = encode_s({4'b0000, imm_double_offset}, rs2_short, rs1_short, 3'b011,
                                     OPCODE_STORE_FP);
          end
          3'b110: begin
            expanded_inst =
                encode_s({5'b00000, imm_word_offset}, rs2_short, rs1_short, 3'b010, OPCODE_STORE);
          end
          3'b111: begin
            expanded_inst =
                encode_s({4'b0000, imm_double_offset}, rs2_short, rs1_short, 3'b011, OPCODE_STORE);
          end
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        unique case (funct3)
          3'b000: begin
            expanded_inst = encode_i(imm_six, rd_full, 3'b000, rd_full, OPCODE_OP_IMM);
          end
          3'b001: begin
            expanded_inst = encode_i(imm_six, rd_full, 3'b000, rd_full, OPCODE_OP_IMM_32);
            illegal = (rd_full == REG_ZERO);
          end
          3'b010: begin
            expanded_inst = encode_i(imm_six, REG_ZERO, 3'b000, rd_full, OPCODE_OP_IMM);
          end
          3'b011: begin
            if (rd_full == REG_SP) begin
              expanded_inst = encode_i(imm_addi16sp, REG_SP, 3'b000, REG_SP, OPCODE_OP_IMM);
              illegal = (imm_addi16sp == '0);
            end else begin
              expanded_inst = {imm_lui, rd_full, OPCODE_LUI};
              illegal = (imm_lui == '0);
            end
          end
          3'b100: begin
            unique case (compressed_inst[11:10])
              2'b00: begin
                expanded_inst = encode_i({6'b000000, shift_amount}, rs1_short, 3'b101, rs1_short,
                                         OPCODE_OP_IMM);
              end
              2'b01: begin
                expanded_inst = encode_i({6'b010000, shift_amount}, rs1_short, 3'b101, rs1_short,
                                         OPCODE_OP_IMM);
              end
              2'b10: begin
                expanded_inst = encode_i(imm_six, rs1_short, 3'b111, rs1_short, OPCODE_OP_IMM);
              end
              default: begin
                unique case ({
                  compressed_inst[12], compressed_inst[6:5]
                })
                  3'b000: begin
                    expanded_inst =
                        encode_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPCODE_OP);
                  end
                  3'b001: begin
                    expanded_inst =
                        encode_r(7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OPCODE_OP);
                  end
                  3'b010: begin
                    expanded_inst =
                        encode_r(7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OPCODE_OP);
                  end
                  3'b011: begin
                    expanded_inst =
                        encode_r(7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OPCODE_OP);
                  end
                  3'b100: begin
                    expanded_inst =
                        encode_r(7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OPCODE_OP_32);
                  end
                  3'b101: begin
                    expanded_inst =
                        encode_r(7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OPCODE_OP_32);
                  end
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: begin
            expanded_inst = encode_j(imm_jump, REG_ZERO);
          end
          3'b110: begin
            expanded_inst = encode_b(imm_branch, REG_ZERO, rs1_short, 3'b000);
          end
          default: begin
            expanded_inst = encode_b(imm_branch, REG_ZERO, rs1_short, 3'b001);
          end
        endcase
      end

      2'b10: begin
        unique case (funct3)
          3'b000: begin
            expanded_inst =
                encode_i({6'b000000, shift_amount}, rd_full, 3'b001, rd_full, OPCODE_OP_IMM);
          end
          3'b001: begin
            expanded_inst = encode_i({3'b000, imm_ldsp}, REG_SP, 3'b011, rd_full, OPCODE_LOAD_FP);
          end
          3'b010: begin
            expanded_inst = encode_i({4'b0000, imm_lwsp}, REG_SP, 3'b010, rd_full, OPCODE_LOAD);
            illegal = (rd_full == REG_ZERO);
          end
          3'b011: begin
            expanded_inst = encode_i({3'b000, imm_ldsp}, REG_SP, 3'b011, rd_full, OPCODE_LOAD);
            illegal = (rd_full == REG_ZERO);
          end
          3'b100: begin
            if (!compressed_inst[12]) begin
              if (rs2_full == REG_ZERO) begin
                expanded_inst = encode_i(12'h000, rd_full, 3'b000, REG_ZERO, OPCODE_JALR);
                illegal = (rd_full == REG_ZERO);
              end else begin
                expanded_inst =
                    encode_r(7'b0000000, rs2_full, REG_ZERO, 3'b000, rd_full, OPCODE_OP);
              end
            end else begin
              if (rs2_full == REG_ZERO) begin
                if (rd_full == REG_ZERO) begin
                  expanded_inst = encode_i(12'h001, REG_ZERO, 3'b000, REG_ZERO, OPCODE_SYSTEM);
                end else begin
                  expanded_inst = encode_i(12'h000, rd_full, 3'b000, REG_RA, OPCODE_JALR);
                end
              end else begin
                expanded_inst = encode_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OPCODE_OP);
              end
            end
          end
          3'b101: begin
            expanded_inst = encode_s({3'b000, imm_sdsp}, rs2_full, REG_SP, 3'b011, OPCODE_STORE_FP);
          end
          3'b110: begin
            expanded_inst = encode_s({4'b0000, imm_swsp}, rs2_full, REG_SP, 3'b010, OPCODE_STORE);
          end
          default: begin
            expanded_inst = encode_s({3'b000, imm_sdsp}, rs2_full, REG_SP, 3'b011, OPCODE_STORE);
          end
        endcase
      end

      // Quadrant 3 holds no 16-bit encoding
      default: illegal = 1'b1;
    endcase

    // Reserved encodings expand to nothing
    if (illegal) begin
      expanded_inst = '0;
    end
  end

endmodule
