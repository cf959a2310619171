// RV64G instruction decoder

module kh_decoder
  import kh_pkg::*;
(
    input  logic      [INST_WIDTH-1:0] inst,
    output logic                       illegal,
    output uop_op_e                    op,
    output logic      [           4:0] fn,
    output logic                       word,
    output logic                       use_imm,
    output uop_reg_t                   rd,
    output uop_reg_t                   rs1,
    output uop_reg_t                   rs2,
    output uop_reg_t                   rs3,
    output logic      [ IMM_WIDTH-1:0] imm,
    output cfi_kind_e                  cfi
);

  // Major opcodes
  localparam logic [6:0] OPCODE_LOAD = 7'b0000011;
  localparam logic [6:0] OPCODE_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPCODE_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPCODE_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPCODE_AUIPC = 7'b0010111;
  localparam logic [6:0] OPCODE_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPCODE_STORE = 7'b0100011;
  localparam logic [6:0] OPCODE_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPCODE_AMO = 7'b0101111;
  localparam logic [6:0] OPCODE_OP = 7'b0110011;
  localparam logic [6:0] OPCODE_LUI = 7'b0110111;
  localparam logic [6:0] OPCODE_OP_32 = 7'b0111011;
  localparam logic [6:0] OPCODE_MADD = 7'b1000011;
  localparam logic [6:0] OPCODE_MSUB = 7'b1000111;
  localparam logic [6:0] OPCODE_NMSUB = 7'b1001011;
  localparam logic [6:0] OPCODE_NMADD = 7'b1001111;
  localparam logic [6:0] OPCODE_OP_FP = 7'b1010011;
  localparam logic [6:0] OPCODE_BRANCH = 7'b1100011;
  localparam logic [6:0] OPCODE_JALR = 7'b1100111;
  localparam logic [6:0] OPCODE_JAL = 7'b1101111;
  localparam logic [6:0] OPCODE_SYSTEM = 7'b1110011;

  // Whole SYSTEM encodings
  localparam logic [31:0] INST_ECALL = 32'h0000_0073;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INST_MRET = 32'h3020_0073;
  localparam logic [31:0] INST_SRET = 32'h1020_0073;
  localparam logic [31:0] INST_WFI = 32'h1050_0073;
  localparam logic [6:0] FUNCT7_SFENCE_VMA = 7'b0001001;

  // funct7 values of OP and OP-32
  localparam logic [6:0] FUNCT7_BASE = 7'b0000000;
  localparam logic [6:0] FUNCT7_ALT = 7'b0100000;
  localparam logic [6:0] FUNCT7_MULDIV = 7'b0000001;

  // OP-FP funct5 values
  localparam logic [4:0] FP_ADD = 5'b00000;
  localparam logic [4:0] FP_SUB = 5'b00001;
  localparam logic [4:0] FP_MUL = 5'b00010;
  localparam logic [4:0] FP_DIV = 5'b00011;
  localparam logic [4:0] FP_SGNJ = 5'b00100;
  localparam logic [4:0] FP_MINMAX = 5'b00101;
  localparam logic [4:0] FP_CVT_FMT = 5'b01000;
  localparam logic [4:0] FP_SQRT = 5'b01011;
  localparam logic [4:0] FP_COMPARE = 5'b10100;
  localparam logic [4:0] FP_CVT_TO_INT = 5'b11000;
  localparam logic [4:0] FP_CVT_FROM_INT = 5'b11010;
  localparam logic [4:0] FP_MV_TO_INT = 5'b11100;
  localparam logic [4:0] FP_MV_FROM_INT = 5'b11110;

  // AMO funct5 values
  localparam logic [4:0] AMO_LR = 5'b00010;
  localparam logic [4:0] AMO_SC = 5'b00011;
  localparam logic [4:0] AMO_SWAP = 5'b00001;
  localparam logic [4:0] AMO_ADD = 5'b00000;
  localparam logic [4:0] AMO_XOR = 5'b00100;
  localparam logic [4:0] AMO_AND = 5'b01100;
  localparam logic [4:0] AMO_OR = 5'b01000;
  localparam logic [4:0] AMO_MIN = 5'b10000;
  localparam logic [4:0] AMO_MAX = 5'b10100;
  localparam logic [4:0] AMO_MINU = 5'b11000;
  localparam logic [4:0] AMO_MAXU = 5'b11100;

  localparam logic [1:0] FMT_S = 2'b00;
  localparam logic [1:0] FMT_D = 2'b01;

  // Fields
  logic [6:0] opcode;
  logic [4:0] rd_index;
  logic [2:0] funct3;
  logic [4:0] rs1_index;
  logic [4:0] rs2_index;
  logic [4:0] rs3_index;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fp_format;
  logic       fp_format_legal;
  logic       rounding_legal;
  logic       rd_link;
  logic       rs1_link;

  assign opcode          = inst[6:0];
  assign rd_index        = inst[11:7];
  assign funct3          = inst[14:12];
  assign rs1_index       = inst[19:15];
  assign rs2_index       = inst[24:20];
  assign rs3_index       = inst[31:27];
  assign funct7          = inst[31:25];
  assign funct5          = inst[31:27];
  assign fp_format       = inst[26:25];
  assign fp_format_legal = (fp_format == FMT_S) || (fp_format == FMT_D);
  assign rounding_legal  = (funct3 != 3'd5) && (funct3 != 3'd6);
  assign rd_link         = (rd_index == 5'd1) || (rd_index == 5'd5);
  assign rs1_link        = (rs1_index == 5'd1) || (rs1_index == 5'd5);

  // Immediates by format
  logic [IMM_WIDTH-1:0] imm_i;
  logic [IMM_WIDTH-1:0] imm_s;
  logic [IMM_WIDTH-1:0] imm_b;
  logic [IMM_WIDTH-1:0] imm_u;
  logic [IMM_WIDTH-1:0] imm_j;
  logic [IMM_WIDTH-1:0] imm_shift;
  logic [IMM_WIDTH-1:0] imm_shift_word;
  logic [IMM_WIDTH-1:0] imm_csr;

  assign imm_i          = {{20{inst[31]}}, inst[31:20]};
  assign imm_s          = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b          = {{20{inst[31]}}, inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u          = {inst[31:12], 12'h000};
  assign imm_j          = {{12{inst[31]}}, inst[19:12], inst[20], inst[30:21], 1'b0};
  assign imm_shift      = {26'd0, inst[25:20]};
  assign imm_shift_word = {27'd0, inst[24:20]};
  assign imm_csr        = {20'd0, inst[31:20]};

  // Operand shapes
  function automatic uop_reg_t int_reg(input logic [4:0] reg_index);
    return '{valid: 1'b1, fp: 1'b0, index: reg_index};
  endfunction

  function automatic uop_reg_t fp_reg(input logic [4:0] reg_index);
    return '{valid: 1'b1, fp: 1'b1, index: reg_index};
  endfunction

  // Decode by major opcode
  always_comb begin
    illegal = 1'b0;
    op      = OP_ALU;
    fn      = '0;
    word    = 1'b0;
    use_imm = 1'b0;
    rd      = '0;
    rs1     = '0;
    rs2     = '0;
    rs3     = '0;
    imm     = '0;
    cfi     = CFI_NONE;

    unique case (opcode)
      OPCODE_LOAD: begin
        op = OP_LOAD;
        fn = {2'b00, funct3};
        rd = int_reg(rd_index);
        rs1 = int_reg(rs1_index);
        imm = imm_i;
        illegal = (funct3 == 3'b111);
      end

      OPCODE_LOAD_FP: begin
        op = OP_FP_LOAD;
        fn = {2'b00, funct3};
        rd = fp_reg(rd_index);
        rs1 = int_reg(rs1_index);
        imm = imm_i;
        illegal = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      OPCODE_MISC_MEM: begin
        op = (funct3 == 3'b001) ? OP_FENCE_I : OP_FENCE;
        illegal = (funct3 != 3'b000) && (funct3 != 3'b001);
      end

      OPCODE_OP_IMM: begin
        op = OP_ALU;
        use_imm = 1'b1;
        rd = int_reg(rd_index);
        rs1 = int_reg(rs1_index);
        unique case (funct3)
          3'b001: begin
            fn = FN_SLL;
            imm = imm_shift;
            illegal = (inst[31:26] != 6'b000000);
          end
          3'b101: begin
            fn = inst[30] ? FN_SRA : FN_SRL;
            imm = imm_shift;
            illegal = (inst[31:26] != 6'b000000) && (inst[31:26] != 6'b010000);
          end
          default: begin
            fn  = {2'b00, funct3};
            imm = imm_i;
          end
        endcase
      end

      OPCODE_AUIPC: begin
        op  = OP_AUIPC;
        rd  = int_reg(rd_index);
        imm = imm_u;
      end

      OPCODE_OP_IMM_32: begin
        op = OP_ALU;
        word = 1'b1;
        use_imm = 1'b1;
        rd = int_reg(rd_index);
        rs1 = int_reg(rs1_index);
        unique case (funct3)
          3'b000: begin
            fn  = FN_ADD;
            imm = imm_i;
          end
          3'b001: begin
            fn = FN_SLL;
            imm = imm_shift_word;
            illegal = (funct7 != FUNCT7_BASE);
          end
          3'b101: begin
            fn = inst[30] ? FN_SRA : FN_SRL;
            imm = imm_shift_word;
            illegal = (funct7 != FUNCT7_BASE) && (funct7 != FUNCT7_ALT);
          end
          default: illegal = 1'b1;
        endcase
      end

      OPCODE_STORE: begin
        op = OP_STORE;
        fn = {2'b00, funct3};
        rs1 = int_reg(rs1_index);
        rs2 = int_reg(rs2_index);
        imm = imm_s;
        illegal = funct3[2];
      end

      OPCODE_STORE_FP: begin
        op = OP_FP_STORE;
        fn = {2'b00, funct3};
        rs1 = int_reg(rs1_index);
        rs2 = fp_reg(rs2_index);
        imm = imm_s;
        illegal = (funct3 != 3'b010) && (funct3 != 3'b011);
      end

      OPCODE_AMO: begin
        op   = OP_AMO;
        fn   = funct5;
        word = (funct3 == 3'b010);
        rd   = int_reg(rd_index);
        rs1  = int_reg(rs1_index);
        rs2  = (funct5 == AMO_LR) ? '0 : int_reg(rs2_index);
        unique case (funct5)
          AMO_LR: illegal = (rs2_index != 5'd0);
          AMO_SC, AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU:
          illegal = 1'b0;
          default: illegal = 1'b1;
        endcase
        if ((funct3 != 3'b010) && (funct3 != 3'b011)) begin
          illegal = 1'b1;
        end
      end

      OPCODE_OP, OPCODE_OP_32: begin
        word = (opcode == OPCODE_OP_32);
        rd   = int_reg(rd_index);
        rs1  = int_reg(rs1_index);
        rs2  = int_reg(rs2_index);
        unique case (funct7)
          FUNCT7_BASE: begin
            op = OP_ALU;
            fn = {2'b00, funct3};
            illegal = word && (funct3 != 3'b000) && (funct3 != 3'b001) && (funct3 != 3'b101);
          end
          FUNCT7_ALT: begin
            op = OP_ALU;
            fn = {2'b01, funct3};
            illegal = (funct3 != 3'b000) && (funct3 != 3'b101);
          end
          FUNCT7_MULDIV: begin
            op = OP_MULDIV;
            fn = {2'b00, funct3};
            illegal = word && (funct3 != 3'b000) && !funct3[2];
          end
          default: illegal = 1'b1;
        endcase
      end

      OPCODE_LUI: begin
        op  = OP_LUI;
        rd  = int_reg(rd_index);
        imm = imm_u;
      end

      OPCODE_MADD, OPCODE_MSUB, OPCODE_NMSUB, OPCODE_NMADD: begin
        op = OP_FP_FMA;
        fn = {3'b000, opcode[3:2]};
        rd = fp_reg(rd_index);
        rs1 = fp_reg(rs1_index);
        rs2 = fp_reg(rs2_index);
        rs3 = fp_reg(rs3_index);
        illegal = !fp_format_legal || !rounding_legal;
      end

      OPCODE_OP_FP: begin
        op  = OP_FP_OP;
        fn  = funct5;
        rd  = fp_reg(rd_index);
        rs1 = fp_reg(rs1_index);
        unique case (funct5)
          FP_ADD, FP_SUB, FP_MUL, FP_DIV: begin
            rs2 = fp_reg(rs2_index);
            illegal = !rounding_legal;
          end
          FP_SQRT: begin
            illegal = !rounding_legal || (rs2_index != 5'd0);
          end
          FP_SGNJ: begin
            rs2 = fp_reg(rs2_index);
            illegal = (funct3 != 3'b000) && (funct3 != 3'b001) && (funct3 != 3'b010);
          end
          FP_MINMAX: begin
            rs2 = fp_reg(rs2_index);
            illegal = (funct3 != 3'b000) && (funct3 != 3'b001);
          end
          FP_CVT_FMT: begin
            // FCVT.S.D has fmt S and source D, FCVT.D.S the reverse
            illegal = !rounding_legal || (rs2_index != {4'b0000, ~fp_format[0]});
          end
          FP_COMPARE: begin
            rd = int_reg(rd_index);
            rs2 = fp_reg(rs2_index);
            illegal = (funct3 != 3'b000) && (funct3 != 3'b001) && (funct3 != 3'b010);
          end
          FP_CVT_TO_INT: begin
            rd = int_reg(rd_index);
            illegal = !rounding_legal || (rs2_index[4:2] != 3'b000);
          end
          FP_CVT_FROM_INT: begin
            rs1 = int_reg(rs1_index);
            illegal = !rounding_legal || (rs2_index[4:2] != 3'b000);
          end
          FP_MV_TO_INT: begin
            rd = int_reg(rd_index);
            illegal = (rs2_index != 5'd0) || ((funct3 != 3'b000) && (funct3 != 3'b001));
          end
          FP_MV_FROM_INT: begin
            rs1 = int_reg(rs1_index);
            illegal = (rs2_index != 5'd0) || (funct3 != 3'b000);
          end
          default: illegal = 1'b1;
        endcase
        if (!fp_format_legal) begin
          illegal = 1'b1;
        end
      end

      OPCODE_BRANCH: begin
        op = OP_BRANCH;
        fn = {2'b00, funct3};
        rs1 = int_reg(rs1_index);
        rs2 = int_reg(rs2_index);
        imm = imm_b;
        cfi = CFI_BRANCH;
        illegal = (funct3 == 3'b010) || (funct3 == 3'b011);
      end

      OPCODE_JALR: begin
        op  = OP_JALR;
        rd  = int_reg(rd_index);
        rs1 = int_reg(rs1_index);
        imm = imm_i;
        if (rd_link) begin
          cfi = CFI_CALL_INDIRECT;
        end else if (rs1_link) begin
          cfi = CFI_RETURN;
        end else begin
          cfi = CFI_INDIRECT;
        end
        illegal = (funct3 != 3'b000);
      end

      OPCODE_JAL: begin
        op  = OP_JAL;
        rd  = int_reg(rd_index);
        imm = imm_j;
        cfi = rd_link ? CFI_CALL : CFI_JUMP;
      end

      OPCODE_SYSTEM: begin
        if (funct3 == 3'b000) begin
          op = OP_SYSTEM;
          unique case (inst)
            INST_ECALL: fn = FN_ECALL;
            INST_EBREAK: fn = FN_EBREAK;
            INST_MRET: fn = FN_MRET;
            INST_SRET: fn = FN_SRET;
            INST_WFI: fn = FN_WFI;
            default: begin
              fn = FN_SFENCE_VMA;
              rs1 = int_reg(rs1_index);
              rs2 = int_reg(rs2_index);
              illegal = (funct7 != FUNCT7_SFENCE_VMA) || (rd_index != 5'd0);
            end
          endcase
        end else begin
          op = OP_CSR;
          fn = {2'b00, funct3};
          rd = int_reg(rd_index);
          rs1 = funct3[2] ? '{valid: 1'b0, fp: 1'b0, index: rs1_index} : int_reg(rs1_index);
          imm = imm_csr;
          illegal = (funct3 == 3'b100);
        end
      end

      default: illegal = 1'b1;
    endcase

    // Illegal encodings leave only the class
    if (illegal) begin
      op      = OP_TRAP;
      fn      = '0;
      word    = 1'b0;
      use_imm = 1'b0;
      rd      = '0;
      rs1     = '0;
      rs2     = '0;
      rs3     = '0;
      imm     = '0;
      cfi     = CFI_NONE;
    end
  end

endmodule
