// Khulna-IFU reference model

package kh_ref_pkg;
  import kh_pkg::*;

  // Page map entry
  typedef struct {
    logic [PPN_WIDTH-1:0] ppn;
    bit                   page_fault;
    bit                   access_fault;
  } page_entry_t;

  // Injected fault
  typedef struct {
    l1i_status_e status;
    bit          persistent;
  } chunk_fault_t;

  // Operand and immediate layout of an instruction
  typedef enum int {
    SHAPE_NONE,
    SHAPE_R,
    SHAPE_I_ALU,
    SHAPE_SHIFT,
    SHAPE_SHIFT_W,
    SHAPE_U,
    SHAPE_J,
    SHAPE_I,
    SHAPE_B,
    SHAPE_S,
    SHAPE_F_LOAD,
    SHAPE_F_STORE,
    SHAPE_LR,
    SHAPE_AMO,
    SHAPE_SFENCE,
    SHAPE_CSR,
    SHAPE_CSR_IMM,
    SHAPE_F_R4,
    SHAPE_F_RRR,
    SHAPE_F_RR,
    SHAPE_F_CMP,
    SHAPE_F_TO_X,
    SHAPE_X_TO_F
  } shape_e;

  // One row of the 32-bit opcode table
  typedef struct {
    string      name;
    logic [31:0] mask;
    logic [31:0] match;
    uop_op_e    op;
    logic [4:0] fn;
    shape_e     shape;
    bit         word;
    bit         has_rm;
  } rule32_t;

  // Compressed forms
  typedef enum int {
    C_ADDI4SPN, C_FLD, C_LW, C_LD, C_FSD, C_SW, C_SD,
    C_ADDI, C_ADDIW, C_LI, C_ADDI16SP, C_LUI, C_SRLI, C_SRAI, C_ANDI,
    C_SUB, C_XOR, C_OR, C_AND, C_SUBW, C_ADDW, C_J, C_BEQZ, C_BNEZ,
    C_SLLI, C_FLDSP, C_LWSP, C_LDSP, C_JR, C_MV, C_EBREAK, C_JALR, C_ADD,
    C_FSDSP, C_SWSP, C_SDSP
  } rvc_form_e;

  // One row of the compressed opcode table
  typedef struct {
    logic [15:0] mask;
    logic [15:0] match;
    rvc_form_e   form;
  } rule16_t;

  // World state
  logic [7:0]   memory[logic [PA_WIDTH-1:0]];
  bit           translation_on;
  page_entry_t  page_map[logic [VPN_WIDTH-1:0]];
  chunk_fault_t chunk_faults[logic [PA_WIDTH-1:0]];
  bit           window_faults[logic [PA_WIDTH-1:0]];
  logic [PC_WIDTH-1:0] trace_pcs[$];

  // Opcode tables
  rule32_t rules32[$];
  rule16_t rules16[$];
  bit      tables_built;

  function automatic void world_reset();
    /*verilator no_inline_task*/
    memory.delete();
    translation_on = 0;
    page_map.delete();
    chunk_faults.delete();
    window_faults.delete();
    trace_pcs.delete();
  endfunction

  // ---------------------------------------------------------------------
  // Memory

  function automatic void mem_write_byte(input logic [PA_WIDTH-1:0] pa, input logic [7:0] b);
    /*verilator no_inline_task*/
    memory[pa] = b;
  endfunction

  // Bytes never written read as zero.
  function automatic logic [7:0] mem_read_byte(input logic [PA_WIDTH-1:0] pa);
    /*verilator no_inline_task*/
    if (memory.exists(pa)) return memory[pa];
    return 8'h00;
  endfunction

  function automatic logic [15:0] mem_read_halfword(input logic [PA_WIDTH-1:0] pa);
    /*verilator no_inline_task*/
    return {mem_read_byte(pa + 1), mem_read_byte(pa)};
  endfunction

  function automatic int hex_digit(input byte c);
    /*verilator no_inline_task*/
    int code;
    code = int'(c);
    if (c >= "0" && c <= "9") return code - 48;
    if (c >= "a" && c <= "f") return code - 87;
    if (c >= "A" && c <= "F") return code - 55;
    return -1;
  endfunction

  // Read an objcopy verilog image: @address lines and hex bytes.
  function automatic bit load_image(input string hex_file);
    /*verilator no_inline_task*/
    int fd;
    string line;
    logic [PA_WIDTH-1:0] address;
    int line_number;
    fd = $fopen(hex_file, "r");
    if (fd == 0) begin
      $error("kh_ref_pkg: cannot open image %s", hex_file);
      return 0;
    end
    address = '0;
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      int position;
      line_number++;
      position = 0;
      while (position < line.len()) begin
        byte c;
        logic [63:0] value;
        int digits;
        bit is_address;
        c = line.getc(position);
        if (c == " " || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
          position++;
          continue;
        end
        is_address = (c == "@");
        if (is_address) position++;
        value = '0;
        digits = 0;
        while (position < line.len() && hex_digit(line.getc(position)) >= 0) begin
          value = (value << 4) | 64'(hex_digit(line.getc(position)));
          digits++;
          position++;
        end
        if (digits == 0 || (!is_address && digits != 2)) begin
          $error("kh_ref_pkg: %s line %0d cannot be parsed: %s", hex_file, line_number, line);
          $fclose(fd);
          return 0;
        end
        if (is_address) begin
          address = value[PA_WIDTH-1:0];
        end else begin
          mem_write_byte(address, value[7:0]);
          address++;
        end
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // ---------------------------------------------------------------------
  // Translation

  function automatic void map_page(input logic [VPN_WIDTH-1:0] vpn, input logic [PPN_WIDTH-1:0] ppn,
                                   input bit page_fault, input bit access_fault);
    /*verilator no_inline_task*/
    page_entry_t entry;
    entry.ppn = ppn;
    entry.page_fault = page_fault;
    entry.access_fault = access_fault;
    page_map[vpn] = entry;
  endfunction

  function automatic void translate(input logic [PC_WIDTH-1:0] va, output logic [PPN_WIDTH-1:0] ppn,
                                    output logic page_fault, output logic access_fault);
    /*verilator no_inline_task*/
    logic [VPN_WIDTH-1:0] vpn;
    vpn = va[PC_WIDTH-1:PAGE_OFFSET_WIDTH];
    page_fault = 0;
    access_fault = 0;
    if (!translation_on) begin
      ppn = va[PA_WIDTH-1:PAGE_OFFSET_WIDTH];
    end else if (page_map.exists(vpn)) begin
      ppn = page_map[vpn].ppn;
      page_fault = page_map[vpn].page_fault;
      access_fault = page_map[vpn].access_fault;
    end else begin
      ppn = '0;
      page_fault = 1;
    end
  endfunction

  // ---------------------------------------------------------------------
  // Fault map

  function automatic logic [PA_WIDTH-1:0] chunk_key(input logic [PA_WIDTH-1:0] pa);
    /*verilator no_inline_task*/
    return {pa[PA_WIDTH-1:3], 3'b000};
  endfunction

  function automatic void set_chunk_status(input logic [PA_WIDTH-1:0] pa, input l1i_status_e status,
                                           input bit persistent);
    /*verilator no_inline_task*/
    chunk_fault_t fault;
    fault.status = status;
    fault.persistent = persistent;
    chunk_faults[chunk_key(pa)] = fault;
  endfunction

  function automatic void set_window_access_fault(input logic [PA_WIDTH-1:0] pa, input bit persistent);
    /*verilator no_inline_task*/
    window_faults[window_base(pa)] = persistent;
  endfunction

  // Remove every fault on the chunks and windows that the byte range touches.
  function automatic void clear_faults(input logic [PA_WIDTH-1:0] pa, input int bytes);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] last;
    logic [PA_WIDTH-1:0] chunk;
    logic [PA_WIDTH-1:0] window;
    if (bytes <= 0) return;
    last = pa + PA_WIDTH'(bytes - 1);
    for (chunk = chunk_key(pa); chunk <= chunk_key(last); chunk += 8) begin
      if (chunk_faults.exists(chunk)) chunk_faults.delete(chunk);
      if (chunk == chunk_key(last)) break;
    end
    for (window = window_base(pa); window <= window_base(last); window += PA_WIDTH'(WINDOW_BYTES)) begin
      if (window_faults.exists(window)) window_faults.delete(window);
      if (window == window_base(last)) break;
    end
  endfunction

  // What the L1I returns for one window read; transient faults are used up here.
  function automatic void l1i_read(input logic [PA_WIDTH-1:0] window_pa, output logic [255:0] data,
                                   output l1i_status_e [CHUNK_COUNT-1:0] status,
                                   output logic access_fault);
    /*verilator no_inline_task*/
    logic [PA_WIDTH-1:0] base;
    base = window_base(window_pa);
    for (int i = 0; i < WINDOW_BYTES; i++) data[8*i+:8] = mem_read_byte(base + PA_WIDTH'(i));
    for (int c = 0; c < CHUNK_COUNT; c++) begin
      logic [PA_WIDTH-1:0] key;
      key = base + PA_WIDTH'(8 * c);
      status[c] = L1I_OK;
      if (chunk_faults.exists(key)) begin
        status[c] = chunk_faults[key].status;
        if (!chunk_faults[key].persistent) chunk_faults.delete(key);
      end
    end
    access_fault = 0;
    if (window_faults.exists(base)) begin
      access_fault = 1;
      if (!window_faults[base]) window_faults.delete(base);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Opcode tables

  // Turn an opcode pattern of 0, 1 and ? (separators ignored) into mask and match.
  function automatic void parse_pattern(input string pattern, input int width, output logic [31:0] mask,
                                        output logic [31:0] match);
    /*verilator no_inline_task*/
    int bit_index;
    mask = '0;
    match = '0;
    bit_index = width - 1;
    for (int i = 0; i < pattern.len(); i++) begin
      byte c;
      c = pattern.getc(i);
      if (c == "_" || c == " ") continue;
      if (bit_index < 0) $fatal(1, "kh_ref_pkg: pattern too long: %s", pattern);
      if (c == "0" || c == "1") begin
        mask[bit_index] = 1'b1;
        match[bit_index] = (c == "1");
      end else if (c != "?") begin
        $fatal(1, "kh_ref_pkg: bad pattern character in %s", pattern);
      end
      bit_index--;
    end
    if (bit_index != -1) $fatal(1, "kh_ref_pkg: pattern too short: %s", pattern);
  endfunction

  function automatic void rule(input string name, input string pattern, input uop_op_e op,
                               input logic [4:0] fn, input shape_e shape, input bit word = 0,
                               input bit has_rm = 0);
    /*verilator no_inline_task*/
    rule32_t row;
    row.name = name;
    parse_pattern(pattern, 32, row.mask, row.match);
    row.op = op;
    row.fn = fn;
    row.shape = shape;
    row.word = word;
    row.has_rm = has_rm;
    rules32.push_back(row);
  endfunction

  function automatic void crule(input string pattern, input rvc_form_e form);
    /*verilator no_inline_task*/
    rule16_t row;
    logic [31:0] mask;
    logic [31:0] match;
    parse_pattern(pattern, 16, mask, match);
    row.mask = mask[15:0];
    row.match = match[15:0];
    row.form = form;
    rules16.push_back(row);
  endfunction

  // Add the S and D rows of a floating-point instruction; the pattern holds ff for fmt.
  function automatic void fp_rule(input string name, input string pattern, input uop_op_e op,
                                  input logic [4:0] fn, input shape_e shape, input bit has_rm);
    /*verilator no_inline_task*/
    string formats[2] = '{"00", "01"};
    string suffix[2] = '{".S", ".D"};
    for (int f = 0; f < 2; f++) begin
      string filled;
      filled = pattern;
      for (int i = 0; i + 1 < filled.len(); i++) begin
        if (filled.getc(i) == "f" && filled.getc(i + 1) == "f") begin
          filled.putc(i, formats[f].getc(0));
          filled.putc(i + 1, formats[f].getc(1));
          break;
        end
      end
      rule({name, suffix[f]}, filled, op, fn, shape, 0, has_rm);
    end
  endfunction

  function automatic void build_tables();
    /*verilator no_inline_task*/
    if (tables_built) return;
    tables_built = 1;

    // RV32I and RV64I
    rule("LUI",    "????????????????????_?????_0110111", OP_LUI, 0, SHAPE_U);
    rule("AUIPC",  "????????????????????_?????_0010111", OP_AUIPC, 0, SHAPE_U);
    rule("JAL",    "????????????????????_?????_1101111", OP_JAL, 0, SHAPE_J);
    rule("JALR",   "????????????_?????_000_?????_1100111", OP_JALR, 0, SHAPE_I);
    rule("BEQ",    "???????_?????_?????_000_?????_1100011", OP_BRANCH, 0, SHAPE_B);
    rule("BNE",    "???????_?????_?????_001_?????_1100011", OP_BRANCH, 1, SHAPE_B);
    rule("BLT",    "???????_?????_?????_100_?????_1100011", OP_BRANCH, 4, SHAPE_B);
    rule("BGE",    "???????_?????_?????_101_?????_1100011", OP_BRANCH, 5, SHAPE_B);
    rule("BLTU",   "???????_?????_?????_110_?????_1100011", OP_BRANCH, 6, SHAPE_B);
    rule("BGEU",   "???????_?????_?????_111_?????_1100011", OP_BRANCH, 7, SHAPE_B);
    rule("LB",     "????????????_?????_000_?????_0000011", OP_LOAD, 0, SHAPE_I);
    rule("LH",     "????????????_?????_001_?????_0000011", OP_LOAD, 1, SHAPE_I);
    rule("LW",     "????????????_?????_010_?????_0000011", OP_LOAD, 2, SHAPE_I);
    rule("LD",     "????????????_?????_011_?????_0000011", OP_LOAD, 3, SHAPE_I);
    rule("LBU",    "????????????_?????_100_?????_0000011", OP_LOAD, 4, SHAPE_I);
    rule("LHU",    "????????????_?????_101_?????_0000011", OP_LOAD, 5, SHAPE_I);
    rule("LWU",    "????????????_?????_110_?????_0000011", OP_LOAD, 6, SHAPE_I);
    rule("SB",     "???????_?????_?????_000_?????_0100011", OP_STORE, 0, SHAPE_S);
    rule("SH",     "???????_?????_?????_001_?????_0100011", OP_STORE, 1, SHAPE_S);
    rule("SW",     "???????_?????_?????_010_?????_0100011", OP_STORE, 2, SHAPE_S);
    rule("SD",     "???????_?????_?????_011_?????_0100011", OP_STORE, 3, SHAPE_S);
    rule("ADDI",   "????????????_?????_000_?????_0010011", OP_ALU, FN_ADD, SHAPE_I_ALU);
    rule("SLTI",   "????????????_?????_010_?????_0010011", OP_ALU, FN_SLT, SHAPE_I_ALU);
    rule("SLTIU",  "????????????_?????_011_?????_0010011", OP_ALU, FN_SLTU, SHAPE_I_ALU);
    rule("XORI",   "????????????_?????_100_?????_0010011", OP_ALU, FN_XOR, SHAPE_I_ALU);
    rule("ORI",    "????????????_?????_110_?????_0010011", OP_ALU, FN_OR, SHAPE_I_ALU);
    rule("ANDI",   "????????????_?????_111_?????_0010011", OP_ALU, FN_AND, SHAPE_I_ALU);
    rule("SLLI",   "000000_??????_?????_001_?????_0010011", OP_ALU, FN_SLL, SHAPE_SHIFT);
    rule("SRLI",   "000000_??????_?????_101_?????_0010011", OP_ALU, FN_SRL, SHAPE_SHIFT);
    rule("SRAI",   "010000_??????_?????_101_?????_0010011", OP_ALU, FN_SRA, SHAPE_SHIFT);
    rule("ADD",    "0000000_?????_?????_000_?????_0110011", OP_ALU, FN_ADD, SHAPE_R);
    rule("SUB",    "0100000_?????_?????_000_?????_0110011", OP_ALU, FN_SUB, SHAPE_R);
    rule("SLL",    "0000000_?????_?????_001_?????_0110011", OP_ALU, FN_SLL, SHAPE_R);
    rule("SLT",    "0000000_?????_?????_010_?????_0110011", OP_ALU, FN_SLT, SHAPE_R);
    rule("SLTU",   "0000000_?????_?????_011_?????_0110011", OP_ALU, FN_SLTU, SHAPE_R);
    rule("XOR",    "0000000_?????_?????_100_?????_0110011", OP_ALU, FN_XOR, SHAPE_R);
    rule("SRL",    "0000000_?????_?????_101_?????_0110011", OP_ALU, FN_SRL, SHAPE_R);
    rule("SRA",    "0100000_?????_?????_101_?????_0110011", OP_ALU, FN_SRA, SHAPE_R);
    rule("OR",     "0000000_?????_?????_110_?????_0110011", OP_ALU, FN_OR, SHAPE_R);
    rule("AND",    "0000000_?????_?????_111_?????_0110011", OP_ALU, FN_AND, SHAPE_R);
    rule("ADDIW",  "????????????_?????_000_?????_0011011", OP_ALU, FN_ADD, SHAPE_I_ALU, 1);
    rule("SLLIW",  "0000000_?????_?????_001_?????_0011011", OP_ALU, FN_SLL, SHAPE_SHIFT_W, 1);
    rule("SRLIW",  "0000000_?????_?????_101_?????_0011011", OP_ALU, FN_SRL, SHAPE_SHIFT_W, 1);
    rule("SRAIW",  "0100000_?????_?????_101_?????_0011011", OP_ALU, FN_SRA, SHAPE_SHIFT_W, 1);
    rule("ADDW",   "0000000_?????_?????_000_?????_0111011", OP_ALU, FN_ADD, SHAPE_R, 1);
    rule("SUBW",   "0100000_?????_?????_000_?????_0111011", OP_ALU, FN_SUB, SHAPE_R, 1);
    rule("SLLW",   "0000000_?????_?????_001_?????_0111011", OP_ALU, FN_SLL, SHAPE_R, 1);
    rule("SRLW",   "0000000_?????_?????_101_?????_0111011", OP_ALU, FN_SRL, SHAPE_R, 1);
    rule("SRAW",   "0100000_?????_?????_101_?????_0111011", OP_ALU, FN_SRA, SHAPE_R, 1);
    rule("FENCE",  "????????????_?????_000_?????_0001111", OP_FENCE, 0, SHAPE_NONE);
    rule("ECALL",  "000000000000_00000_000_00000_1110011", OP_SYSTEM, FN_ECALL, SHAPE_NONE);
    rule("EBREAK", "000000000001_00000_000_00000_1110011", OP_SYSTEM, FN_EBREAK, SHAPE_NONE);

    // Zifencei
    rule("FENCE.I", "????????????_?????_001_?????_0001111", OP_FENCE_I, 0, SHAPE_NONE);

    // Zicsr
    rule("CSRRW",  "????????????_?????_001_?????_1110011", OP_CSR, 1, SHAPE_CSR);
    rule("CSRRS",  "????????????_?????_010_?????_1110011", OP_CSR, 2, SHAPE_CSR);
    rule("CSRRC",  "????????????_?????_011_?????_1110011", OP_CSR, 3, SHAPE_CSR);
    rule("CSRRWI", "????????????_?????_101_?????_1110011", OP_CSR, 5, SHAPE_CSR_IMM);
    rule("CSRRSI", "????????????_?????_110_?????_1110011", OP_CSR, 6, SHAPE_CSR_IMM);
    rule("CSRRCI", "????????????_?????_111_?????_1110011", OP_CSR, 7, SHAPE_CSR_IMM);

    // Privileged
    rule("MRET",       "0011000_00010_00000_000_00000_1110011", OP_SYSTEM, FN_MRET, SHAPE_NONE);
    rule("SRET",       "0001000_00010_00000_000_00000_1110011", OP_SYSTEM, FN_SRET, SHAPE_NONE);
    rule("WFI",        "0001000_00101_00000_000_00000_1110011", OP_SYSTEM, FN_WFI, SHAPE_NONE);
    rule("SFENCE.VMA", "0001001_?????_?????_000_00000_1110011", OP_SYSTEM, FN_SFENCE_VMA, SHAPE_SFENCE);

    // RV32M and RV64M
    rule("MUL",    "0000001_?????_?????_000_?????_0110011", OP_MULDIV, 0, SHAPE_R);
    rule("MULH",   "0000001_?????_?????_001_?????_0110011", OP_MULDIV, 1, SHAPE_R);
    rule("MULHSU", "0000001_?????_?????_010_?????_0110011", OP_MULDIV, 2, SHAPE_R);
    rule("MULHU",  "0000001_?????_?????_011_?????_0110011", OP_MULDIV, 3, SHAPE_R);
    rule("DIV",    "0000001_?????_?????_100_?????_0110011", OP_MULDIV, 4, SHAPE_R);
    rule("DIVU",   "0000001_?????_?????_101_?????_0110011", OP_MULDIV, 5, SHAPE_R);
    rule("REM",    "0000001_?????_?????_110_?????_0110011", OP_MULDIV, 6, SHAPE_R);
    rule("REMU",   "0000001_?????_?????_111_?????_0110011", OP_MULDIV, 7, SHAPE_R);
    rule("MULW",   "0000001_?????_?????_000_?????_0111011", OP_MULDIV, 0, SHAPE_R, 1);
    rule("DIVW",   "0000001_?????_?????_100_?????_0111011", OP_MULDIV, 4, SHAPE_R, 1);
    rule("DIVUW",  "0000001_?????_?????_101_?????_0111011", OP_MULDIV, 5, SHAPE_R, 1);
    rule("REMW",   "0000001_?????_?????_110_?????_0111011", OP_MULDIV, 6, SHAPE_R, 1);
    rule("REMUW",  "0000001_?????_?????_111_?????_0111011", OP_MULDIV, 7, SHAPE_R, 1);

    // RV32A and RV64A
    for (int width = 2; width <= 3; width++) begin
      string f3;
      string sfx;
      bit is_word;
      f3 = (width == 2) ? "010" : "011";
      sfx = (width == 2) ? ".W" : ".D";
      is_word = (width == 2);
      rule({"LR", sfx},       {"00010_??_00000_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b00010, SHAPE_LR, is_word);
      rule({"SC", sfx},       {"00011_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b00011, SHAPE_AMO, is_word);
      rule({"AMOSWAP", sfx},  {"00001_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b00001, SHAPE_AMO, is_word);
      rule({"AMOADD", sfx},   {"00000_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b00000, SHAPE_AMO, is_word);
      rule({"AMOXOR", sfx},   {"00100_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b00100, SHAPE_AMO, is_word);
      rule({"AMOAND", sfx},   {"01100_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b01100, SHAPE_AMO, is_word);
      rule({"AMOOR", sfx},    {"01000_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b01000, SHAPE_AMO, is_word);
      rule({"AMOMIN", sfx},   {"10000_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b10000, SHAPE_AMO, is_word);
      rule({"AMOMAX", sfx},   {"10100_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b10100, SHAPE_AMO, is_word);
      rule({"AMOMINU", sfx},  {"11000_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b11000, SHAPE_AMO, is_word);
      rule({"AMOMAXU", sfx},  {"11100_??_?????_?????_", f3, "_?????_0101111"}, OP_AMO, 5'b11100, SHAPE_AMO, is_word);
    end

    // RV32F, RV32D, RV64F and RV64D
    rule("FLW", "????????????_?????_010_?????_0000111", OP_FP_LOAD, 2, SHAPE_F_LOAD);
    rule("FLD", "????????????_?????_011_?????_0000111", OP_FP_LOAD, 3, SHAPE_F_LOAD);
    rule("FSW", "???????_?????_?????_010_?????_0100111", OP_FP_STORE, 2, SHAPE_F_STORE);
    rule("FSD", "???????_?????_?????_011_?????_0100111", OP_FP_STORE, 3, SHAPE_F_STORE);
    fp_rule("FMADD",  "?????_ff_?????_?????_???_?????_1000011", OP_FP_FMA, FN_FMADD, SHAPE_F_R4, 1);
    fp_rule("FMSUB",  "?????_ff_?????_?????_???_?????_1000111", OP_FP_FMA, FN_FMSUB, SHAPE_F_R4, 1);
    fp_rule("FNMSUB", "?????_ff_?????_?????_???_?????_1001011", OP_FP_FMA, FN_FNMSUB, SHAPE_F_R4, 1);
    fp_rule("FNMADD", "?????_ff_?????_?????_???_?????_1001111", OP_FP_FMA, FN_FNMADD, SHAPE_F_R4, 1);
    fp_rule("FADD",   "00000_ff_?????_?????_???_?????_1010011", OP_FP_OP, 5'b00000, SHAPE_F_RRR, 1);
    fp_rule("FSUB",   "00001_ff_?????_?????_???_?????_1010011", OP_FP_OP, 5'b00001, SHAPE_F_RRR, 1);
    fp_rule("FMUL",   "00010_ff_?????_?????_???_?????_1010011", OP_FP_OP, 5'b00010, SHAPE_F_RRR, 1);
    fp_rule("FDIV",   "00011_ff_?????_?????_???_?????_1010011", OP_FP_OP, 5'b00011, SHAPE_F_RRR, 1);
    fp_rule("FSQRT",  "01011_ff_00000_?????_???_?????_1010011", OP_FP_OP, 5'b01011, SHAPE_F_RR, 1);
    fp_rule("FSGNJ",  "00100_ff_?????_?????_000_?????_1010011", OP_FP_OP, 5'b00100, SHAPE_F_RRR, 0);
    fp_rule("FSGNJN", "00100_ff_?????_?????_001_?????_1010011", OP_FP_OP, 5'b00100, SHAPE_F_RRR, 0);
    fp_rule("FSGNJX", "00100_ff_?????_?????_010_?????_1010011", OP_FP_OP, 5'b00100, SHAPE_F_RRR, 0);
    fp_rule("FMIN",   "00101_ff_?????_?????_000_?????_1010011", OP_FP_OP, 5'b00101, SHAPE_F_RRR, 0);
    fp_rule("FMAX",   "00101_ff_?????_?????_001_?????_1010011", OP_FP_OP, 5'b00101, SHAPE_F_RRR, 0);
    fp_rule("FEQ",    "10100_ff_?????_?????_010_?????_1010011", OP_FP_OP, 5'b10100, SHAPE_F_CMP, 0);
    fp_rule("FLT",    "10100_ff_?????_?????_001_?????_1010011", OP_FP_OP, 5'b10100, SHAPE_F_CMP, 0);
    fp_rule("FLE",    "10100_ff_?????_?????_000_?????_1010011", OP_FP_OP, 5'b10100, SHAPE_F_CMP, 0);
    fp_rule("FCLASS", "11100_ff_00000_?????_001_?????_1010011", OP_FP_OP, 5'b11100, SHAPE_F_TO_X, 0);
    fp_rule("FCVT.W",  "11000_ff_00000_?????_???_?????_1010011", OP_FP_OP, 5'b11000, SHAPE_F_TO_X, 1);
    fp_rule("FCVT.WU", "11000_ff_00001_?????_???_?????_1010011", OP_FP_OP, 5'b11000, SHAPE_F_TO_X, 1);
    fp_rule("FCVT.L",  "11000_ff_00010_?????_???_?????_1010011", OP_FP_OP, 5'b11000, SHAPE_F_TO_X, 1);
    fp_rule("FCVT.LU", "11000_ff_00011_?????_???_?????_1010011", OP_FP_OP, 5'b11000, SHAPE_F_TO_X, 1);
    fp_rule("FCVT.FROM.W",  "11010_ff_00000_?????_???_?????_1010011", OP_FP_OP, 5'b11010, SHAPE_X_TO_F, 1);
    fp_rule("FCVT.FROM.WU", "11010_ff_00001_?????_???_?????_1010011", OP_FP_OP, 5'b11010, SHAPE_X_TO_F, 1);
    fp_rule("FCVT.FROM.L",  "11010_ff_00010_?????_???_?????_1010011", OP_FP_OP, 5'b11010, SHAPE_X_TO_F, 1);
    fp_rule("FCVT.FROM.LU", "11010_ff_00011_?????_???_?????_1010011", OP_FP_OP, 5'b11010, SHAPE_X_TO_F, 1);
    fp_rule("FMV.X",  "11100_ff_00000_?????_000_?????_1010011", OP_FP_OP, 5'b11100, SHAPE_F_TO_X, 0);
    fp_rule("FMV.FROM.X", "11110_ff_00000_?????_000_?????_1010011", OP_FP_OP, 5'b11110, SHAPE_X_TO_F, 0);
    rule("FCVT.S.D", "01000_00_00001_?????_???_?????_1010011", OP_FP_OP, 5'b01000, SHAPE_F_RR, 0, 1);
    rule("FCVT.D.S", "01000_01_00000_?????_???_?????_1010011", OP_FP_OP, 5'b01000, SHAPE_F_RR, 0, 1);

    // C extension, quadrant 0
    crule("000_????????_???_00", C_ADDI4SPN);
    crule("001_???_???_??_???_00", C_FLD);
    crule("010_???_???_??_???_00", C_LW);
    crule("011_???_???_??_???_00", C_LD);
    crule("101_???_???_??_???_00", C_FSD);
    crule("110_???_???_??_???_00", C_SW);
    crule("111_???_???_??_???_00", C_SD);

    // C extension, quadrant 1
    crule("000_?_?????_?????_01", C_ADDI);
    crule("001_?_?????_?????_01", C_ADDIW);
    crule("010_?_?????_?????_01", C_LI);
    crule("011_?_00010_?????_01", C_ADDI16SP);
    crule("011_?_?????_?????_01", C_LUI);
    crule("100_?_00_???_?????_01", C_SRLI);
    crule("100_?_01_???_?????_01", C_SRAI);
    crule("100_?_10_???_?????_01", C_ANDI);
    crule("100_0_11_???_00_???_01", C_SUB);
    crule("100_0_11_???_01_???_01", C_XOR);
    crule("100_0_11_???_10_???_01", C_OR);
    crule("100_0_11_???_11_???_01", C_AND);
    crule("100_1_11_???_00_???_01", C_SUBW);
    crule("100_1_11_???_01_???_01", C_ADDW);
    crule("101_???????????_01", C_J);
    crule("110_???_???_?????_01", C_BEQZ);
    crule("111_???_???_?????_01", C_BNEZ);

    // C extension, quadrant 2
    crule("000_?_?????_?????_10", C_SLLI);
    crule("001_?_?????_?????_10", C_FLDSP);
    crule("010_?_?????_?????_10", C_LWSP);
    crule("011_?_?????_?????_10", C_LDSP);
    crule("100_0_?????_00000_10", C_JR);
    crule("100_0_?????_?????_10", C_MV);
    crule("100_1_00000_00000_10", C_EBREAK);
    crule("100_1_?????_00000_10", C_JALR);
    crule("100_1_?????_?????_10", C_ADD);
    crule("101_??????_?????_10", C_FSDSP);
    crule("110_??????_?????_10", C_SWSP);
    crule("111_??????_?????_10", C_SDSP);
  endfunction

  // ---------------------------------------------------------------------
  // Immediates, written in the manual's notation

  // Gather the bits hi..lo of an encoding into an immediate whose bit positions are listed
  // in the manual's notation, for example "5:4|9:6|2|3" or "12|10:5".
  function automatic logic [31:0] scatter(input logic [31:0] bits, input int hi, input int lo,
                                          input string layout);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int source;
    int position;
    value = '0;
    source = hi;
    position = 0;
    while (position < layout.len()) begin
      int first;
      int last;
      first = 0;
      while (position < layout.len() && layout.getc(position) >= "0" && layout.getc(position) <= "9") begin
        first = first * 10 + (int'(layout.getc(position)) - 48);
        position++;
      end
      last = first;
      if (position < layout.len() && layout.getc(position) == ":") begin
        position++;
        last = 0;
        while (position < layout.len() && layout.getc(position) >= "0" && layout.getc(position) <= "9") begin
          last = last * 10 + (int'(layout.getc(position)) - 48);
          position++;
        end
      end
      for (int b = first; b >= last; b--) begin
        value[b] = bits[source];
        source--;
      end
      if (position < layout.len()) position++;
    end
    if (source != lo - 1) $fatal(1, "kh_ref_pkg: layout %s does not fill bits %0d:%0d", layout, hi, lo);
    return value;
  endfunction

  function automatic logic [31:0] sign_extend(input logic [31:0] value, input int top_bit);
    /*verilator no_inline_task*/
    logic [31:0] result;
    result = value;
    for (int b = top_bit + 1; b < 32; b++) result[b] = value[top_bit];
    return result;
  endfunction

  function automatic logic [31:0] imm_i(input logic [31:0] inst);
    /*verilator no_inline_task*/
    return sign_extend(scatter(inst, 31, 20, "11:0"), 11);
  endfunction

  function automatic logic [31:0] imm_s(input logic [31:0] inst);
    /*verilator no_inline_task*/
    return sign_extend(scatter(inst, 31, 25, "11:5") | scatter(inst, 11, 7, "4:0"), 11);
  endfunction

  function automatic logic [31:0] imm_b(input logic [31:0] inst);
    /*verilator no_inline_task*/
    return sign_extend(scatter(inst, 31, 25, "12|10:5") | scatter(inst, 11, 7, "4:1|11"), 12);
  endfunction

  function automatic logic [31:0] imm_u(input logic [31:0] inst);
    /*verilator no_inline_task*/
    return scatter(inst, 31, 12, "31:12");
  endfunction

  function automatic logic [31:0] imm_j(input logic [31:0] inst);
    /*verilator no_inline_task*/
    return sign_extend(scatter(inst, 31, 12, "20|10:1|11|19:12"), 20);
  endfunction

  // ---------------------------------------------------------------------
  // 32-bit encoders for the expansion of compressed instructions

  function automatic logic [31:0] encode_r(input logic [6:0] funct7, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3,
                                           input logic [4:0] rd, input logic [6:0] opcode);
    /*verilator no_inline_task*/
    return {funct7, rs2, rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_i(input logic [31:0] imm, input logic [4:0] rs1,
                                           input logic [2:0] funct3, input logic [4:0] rd,
                                           input logic [6:0] opcode);
    /*verilator no_inline_task*/
    return {imm[11:0], rs1, funct3, rd, opcode};
  endfunction

  function automatic logic [31:0] encode_s(input logic [31:0] imm, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3,
                                           input logic [6:0] opcode);
    /*verilator no_inline_task*/
    return {imm[11:5], rs2, rs1, funct3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] encode_b(input logic [31:0] imm, input logic [4:0] rs2,
                                           input logic [4:0] rs1, input logic [2:0] funct3);
    /*verilator no_inline_task*/
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] encode_j(input logic [31:0] imm, input logic [4:0] rd);
    /*verilator no_inline_task*/
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, 7'b1101111};
  endfunction

  // ---------------------------------------------------------------------
  // Compressed expansion

  // Expand a compressed instruction to its RV64 32-bit form; legal is cleared for reserved encodings.
  function automatic void expand_rvc(input logic [15:0] half, output logic [31:0] inst, output bit legal);
    /*verilator no_inline_task*/
    logic [31:0] h;
    logic [4:0] rd_full;
    logic [4:0] rs2_full;
    logic [4:0] rd_prime;
    logic [4:0] rs1_prime;
    logic [4:0] rs2_prime;
    logic [31:0] imm6;
    logic [31:0] uimm;
    int found;
    build_tables();
    h = {16'b0, half};
    rd_full = half[11:7];
    rs2_full = half[6:2];
    rd_prime = {2'b01, half[4:2]};
    rs1_prime = {2'b01, half[9:7]};
    rs2_prime = {2'b01, half[4:2]};
    imm6 = sign_extend(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:0"), 5);
    inst = '0;
    legal = 0;
    found = -1;
    foreach (rules16[i]) begin
      if ((half & rules16[i].mask) == rules16[i].match) begin
        found = i;
        break;
      end
    end
    if (found < 0) return;
    legal = 1;
    case (rules16[found].form)
      C_ADDI4SPN: begin
        uimm = scatter(h, 12, 5, "5:4|9:6|2|3");
        legal = (uimm != 0);
        inst = encode_i(uimm, 5'd2, 3'b000, rd_prime, 7'b0010011);
      end
      C_FLD: inst = encode_i(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "7:6"), rs1_prime, 3'b011, rd_prime, 7'b0000111);
      C_LW:  inst = encode_i(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "2|6"), rs1_prime, 3'b010, rd_prime, 7'b0000011);
      C_LD:  inst = encode_i(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "7:6"), rs1_prime, 3'b011, rd_prime, 7'b0000011);
      C_FSD: inst = encode_s(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "7:6"), rs2_prime, rs1_prime, 3'b011, 7'b0100111);
      C_SW:  inst = encode_s(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "2|6"), rs2_prime, rs1_prime, 3'b010, 7'b0100011);
      C_SD:  inst = encode_s(scatter(h, 12, 10, "5:3") | scatter(h, 6, 5, "7:6"), rs2_prime, rs1_prime, 3'b011, 7'b0100011);
      C_ADDI: inst = encode_i(imm6, rd_full, 3'b000, rd_full, 7'b0010011);
      C_ADDIW: begin
        legal = (rd_full != 0);
        inst = encode_i(imm6, rd_full, 3'b000, rd_full, 7'b0011011);
      end
      C_LI: inst = encode_i(imm6, 5'd0, 3'b000, rd_full, 7'b0010011);
      C_ADDI16SP: begin
        uimm = sign_extend(scatter(h, 12, 12, "9") | scatter(h, 6, 2, "4|6|8:7|5"), 9);
        legal = (uimm != 0);
        inst = encode_i(uimm, 5'd2, 3'b000, 5'd2, 7'b0010011);
      end
      C_LUI: begin
        uimm = sign_extend(scatter(h, 12, 12, "17") | scatter(h, 6, 2, "16:12"), 17);
        legal = (uimm != 0);
        inst = {uimm[31:12], rd_full, 7'b0110111};
      end
      C_SRLI: inst = encode_i(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:0"), rs1_prime, 3'b101, rs1_prime, 7'b0010011);
      C_SRAI: inst = encode_i(32'h400 | scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:0"), rs1_prime, 3'b101, rs1_prime, 7'b0010011);
      C_ANDI: inst = encode_i(imm6, rs1_prime, 3'b111, rs1_prime, 7'b0010011);
      C_SUB:  inst = encode_r(7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, 7'b0110011);
      C_XOR:  inst = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b100, rs1_prime, 7'b0110011);
      C_OR:   inst = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b110, rs1_prime, 7'b0110011);
      C_AND:  inst = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b111, rs1_prime, 7'b0110011);
      C_SUBW: inst = encode_r(7'b0100000, rs2_prime, rs1_prime, 3'b000, rs1_prime, 7'b0111011);
      C_ADDW: inst = encode_r(7'b0000000, rs2_prime, rs1_prime, 3'b000, rs1_prime, 7'b0111011);
      C_J: inst = encode_j(sign_extend(scatter(h, 12, 2, "11|4|9:8|10|6|7|3:1|5"), 11), 5'd0);
      C_BEQZ: inst = encode_b(sign_extend(scatter(h, 12, 10, "8|4:3") | scatter(h, 6, 2, "7:6|2:1|5"), 8), 5'd0, rs1_prime, 3'b000);
      C_BNEZ: inst = encode_b(sign_extend(scatter(h, 12, 10, "8|4:3") | scatter(h, 6, 2, "7:6|2:1|5"), 8), 5'd0, rs1_prime, 3'b001);
      C_SLLI: inst = encode_i(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:0"), rd_full, 3'b001, rd_full, 7'b0010011);
      C_FLDSP: inst = encode_i(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:3|8:6"), 5'd2, 3'b011, rd_full, 7'b0000111);
      C_LWSP: begin
        legal = (rd_full != 0);
        inst = encode_i(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:2|7:6"), 5'd2, 3'b010, rd_full, 7'b0000011);
      end
      C_LDSP: begin
        legal = (rd_full != 0);
        inst = encode_i(scatter(h, 12, 12, "5") | scatter(h, 6, 2, "4:3|8:6"), 5'd2, 3'b011, rd_full, 7'b0000011);
      end
      C_JR: begin
        legal = (rd_full != 0);
        inst = encode_i(32'd0, rd_full, 3'b000, 5'd0, 7'b1100111);
      end
      C_MV: inst = encode_r(7'b0000000, rs2_full, 5'd0, 3'b000, rd_full, 7'b0110011);
      C_EBREAK: inst = 32'h0010_0073;
      C_JALR: inst = encode_i(32'd0, rd_full, 3'b000, 5'd1, 7'b1100111);
      C_ADD: inst = encode_r(7'b0000000, rs2_full, rd_full, 3'b000, rd_full, 7'b0110011);
      C_FSDSP: inst = encode_s(scatter(h, 12, 7, "5:3|8:6"), rs2_full, 5'd2, 3'b011, 7'b0100111);
      C_SWSP:  inst = encode_s(scatter(h, 12, 7, "5:2|7:6"), rs2_full, 5'd2, 3'b010, 7'b0100011);
      C_SDSP:  inst = encode_s(scatter(h, 12, 7, "5:3|8:6"), rs2_full, 5'd2, 3'b011, 7'b0100011);
      default: legal = 0;
    endcase
    if (!legal) inst = '0;
  endfunction

  // ---------------------------------------------------------------------
  // Reference decode

  function automatic uop_reg_t reg_operand(input logic [4:0] index, input bit fp);
    /*verilator no_inline_task*/
    uop_reg_t operand;
    operand.valid = 1'b1;
    operand.fp = fp;
    operand.index = index;
    return operand;
  endfunction

  function automatic bit is_link(input logic [4:0] index);
    /*verilator no_inline_task*/
    return index == 5'd1 || index == 5'd5;
  endfunction

  function automatic uop_t illegal_uop(input logic [PC_WIDTH-1:0] pc, input logic [31:0] raw,
                                       input bit compressed);
    /*verilator no_inline_task*/
    uop_t uop;
    uop = '0;
    uop.pc = pc;
    uop.compressed = compressed;
    uop.inst = raw;
    uop.op = OP_TRAP;
    uop.trap = 1'b1;
    uop.trap_cause = CAUSE_ILLEGAL;
    uop.tval = PC_WIDTH'(raw);
    return uop;
  endfunction

  // Name of the table row an encoding matches, or "" when none does.
  function automatic string rule_name(input logic [31:0] inst);
    /*verilator no_inline_task*/
    build_tables();
    foreach (rules32[i]) begin
      if ((inst & rules32[i].mask) == rules32[i].match) begin
        if (rules32[i].has_rm && (inst[14:12] == 3'd5 || inst[14:12] == 3'd6)) return {rules32[i].name, "/rm"};
        return rules32[i].name;
      end
    end
    return "";
  endfunction

  // Readable name of an encoding for reports, such as "C.LUI>LUI" or "illegal".
  function automatic string instruction_name(input logic [31:0] bits);
    /*verilator no_inline_task*/
    logic [31:0] expanded;
    bit legal;
    string name;
    build_tables();
    if (bits[1:0] != 2'b11) begin
      string form;
      form = "C.reserved";
      foreach (rules16[i]) begin
        if ((bits[15:0] & rules16[i].mask) == rules16[i].match) begin
          form = rules16[i].form.name();
          form = {"C.", form.substr(2, form.len() - 1)};
          break;
        end
      end
      expand_rvc(bits[15:0], expanded, legal);
      if (!legal) return {form, ">illegal"};
      name = rule_name(expanded);
      return {form, ">", (name == "") ? "illegal" : name};
    end
    if (bits[4:2] == 3'b111) return "illegal";
    name = rule_name(bits);
    return (name == "") ? "illegal" : name;
  endfunction

  function automatic uop_t decode32(input logic [PC_WIDTH-1:0] pc, input logic [31:0] inst,
                                    output bit legal);
    /*verilator no_inline_task*/
    uop_t uop;
    int found;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [4:0] rs3;
    build_tables();
    uop = '0;
    legal = 0;
    found = -1;
    foreach (rules32[i]) begin
      if ((inst & rules32[i].mask) == rules32[i].match) begin
        found = i;
        break;
      end
    end
    if (found < 0) return uop;
    if (rules32[found].has_rm && (inst[14:12] == 3'd5 || inst[14:12] == 3'd6)) return uop;
    legal = 1;

    rd = inst[11:7];
    rs1 = inst[19:15];
    rs2 = inst[24:20];
    rs3 = inst[31:27];
    uop.pc = pc;
    uop.inst = inst;
    uop.op = rules32[found].op;
    uop.fn = rules32[found].fn;
    uop.word = rules32[found].word;
    case (rules32[found].shape)
      SHAPE_R, SHAPE_AMO: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.rs2 = reg_operand(rs2, 0);
      end
      SHAPE_I_ALU: begin
        uop.use_imm = 1;
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = imm_i(inst);
      end
      SHAPE_SHIFT: begin
        uop.use_imm = 1;
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = scatter(inst, 25, 20, "5:0");
      end
      SHAPE_SHIFT_W: begin
        uop.use_imm = 1;
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = scatter(inst, 24, 20, "4:0");
      end
      SHAPE_U: begin
        uop.rd = reg_operand(rd, 0);
        uop.imm = imm_u(inst);
      end
      SHAPE_J: begin
        uop.rd = reg_operand(rd, 0);
        uop.imm = imm_j(inst);
      end
      SHAPE_I: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = imm_i(inst);
      end
      SHAPE_B: begin
        uop.rs1 = reg_operand(rs1, 0);
        uop.rs2 = reg_operand(rs2, 0);
        uop.imm = imm_b(inst);
      end
      SHAPE_S: begin
        uop.rs1 = reg_operand(rs1, 0);
        uop.rs2 = reg_operand(rs2, 0);
        uop.imm = imm_s(inst);
      end
      SHAPE_F_LOAD: begin
        uop.rd = reg_operand(rd, 1);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = imm_i(inst);
      end
      SHAPE_F_STORE: begin
        uop.rs1 = reg_operand(rs1, 0);
        uop.rs2 = reg_operand(rs2, 1);
        uop.imm = imm_s(inst);
      end
      SHAPE_LR: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
      end
      SHAPE_SFENCE: begin
        uop.rs1 = reg_operand(rs1, 0);
        uop.rs2 = reg_operand(rs2, 0);
      end
      SHAPE_CSR: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 0);
        uop.imm = scatter(inst, 31, 20, "11:0");
      end
      SHAPE_CSR_IMM: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1.index = rs1;
        uop.imm = scatter(inst, 31, 20, "11:0");
      end
      SHAPE_F_R4: begin
        uop.rd = reg_operand(rd, 1);
        uop.rs1 = reg_operand(rs1, 1);
        uop.rs2 = reg_operand(rs2, 1);
        uop.rs3 = reg_operand(rs3, 1);
      end
      SHAPE_F_RRR: begin
        uop.rd = reg_operand(rd, 1);
        uop.rs1 = reg_operand(rs1, 1);
        uop.rs2 = reg_operand(rs2, 1);
      end
      SHAPE_F_RR: begin
        uop.rd = reg_operand(rd, 1);
        uop.rs1 = reg_operand(rs1, 1);
      end
      SHAPE_F_CMP: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 1);
        uop.rs2 = reg_operand(rs2, 1);
      end
      SHAPE_F_TO_X: begin
        uop.rd = reg_operand(rd, 0);
        uop.rs1 = reg_operand(rs1, 1);
      end
      SHAPE_X_TO_F: begin
        uop.rd = reg_operand(rd, 1);
        uop.rs1 = reg_operand(rs1, 0);
      end
      default: ;
    endcase

    // Control-transfer kind
    case (uop.op)
      OP_BRANCH: uop.cfi = CFI_BRANCH;
      OP_JAL: uop.cfi = is_link(rd) ? CFI_CALL : CFI_JUMP;
      OP_JALR: begin
        if (is_link(rd)) uop.cfi = CFI_CALL_INDIRECT;
        else if (is_link(rs1)) uop.cfi = CFI_RETURN;
        else uop.cfi = CFI_INDIRECT;
      end
      default: uop.cfi = CFI_NONE;
    endcase
    return uop;
  endfunction

  function automatic uop_t decode(input logic [PC_WIDTH-1:0] pc, input logic [31:0] bits);
    /*verilator no_inline_task*/
    uop_t uop;
    bit legal;
    logic [31:0] expanded;
    if (bits[1:0] != 2'b11) begin
      expand_rvc(bits[15:0], expanded, legal);
      if (legal) uop = decode32(pc, expanded, legal);
      if (!legal) return illegal_uop(pc, {16'b0, bits[15:0]}, 1'b1);
      uop.compressed = 1'b1;
      return uop;
    end
    if (bits[4:2] == 3'b111) return illegal_uop(pc, bits, 1'b0);
    uop = decode32(pc, bits, legal);
    if (!legal) return illegal_uop(pc, bits, 1'b0);
    return uop;
  endfunction

  // ---------------------------------------------------------------------
  // Expectations in the current world

  // Fetch fault of one halfword at a PC, by the priority of the trap rules (no transient effects).
  function automatic trap_cause_e halfword_fault(input logic [PC_WIDTH-1:0] pc, output logic [15:0] bits);
    /*verilator no_inline_task*/
    logic [PPN_WIDTH-1:0] ppn;
    logic page_fault;
    logic access_fault;
    logic [PA_WIDTH-1:0] pa;
    logic [PA_WIDTH-1:0] key;
    bits = '0;
    translate(pc, ppn, page_fault, access_fault);
    if (page_fault) return CAUSE_FETCH_PAGE;
    if (access_fault) return CAUSE_FETCH_ACCESS;
    pa = {ppn, pc[PAGE_OFFSET_WIDTH-1:0]};
    if (window_faults.exists(window_base(pa)) && window_faults[window_base(pa)]) return CAUSE_FETCH_ACCESS;
    key = chunk_key(pa);
    if (chunk_faults.exists(key) && chunk_faults[key].persistent &&
        (chunk_faults[key].status == L1I_POISON || chunk_faults[key].status == L1I_UNCORRECTABLE))
      return CAUSE_HARDWARE_ERROR;
    bits = mem_read_halfword(pa);
    return CAUSE_NONE;
  endfunction

  function automatic uop_t fetch_fault_uop(input logic [PC_WIDTH-1:0] pc, input trap_cause_e cause,
                                           input logic [PC_WIDTH-1:0] fault_pc);
    /*verilator no_inline_task*/
    uop_t uop;
    uop = '0;
    uop.pc = pc;
    uop.op = OP_TRAP;
    uop.trap = 1'b1;
    uop.trap_cause = cause;
    uop.tval = fault_pc;
    return uop;
  endfunction

  function automatic uop_t expected_uop(input logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [15:0] low;
    logic [15:0] high;
    trap_cause_e cause;
    cause = halfword_fault(pc, low);
    if (cause != CAUSE_NONE) return fetch_fault_uop(pc, cause, pc);
    if (low[1:0] != 2'b11) return decode(pc, {16'b0, low});
    cause = halfword_fault(pc + 2, high);
    if (cause != CAUSE_NONE) return fetch_fault_uop(pc, cause, pc + 2);
    return decode(pc, {high, low});
  endfunction

  // Length from the bits in memory; a PC whose first halfword cannot be read counts as 2.
  function automatic int instruction_length(input logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [PPN_WIDTH-1:0] ppn;
    logic page_fault;
    logic access_fault;
    logic [15:0] low;
    translate(pc, ppn, page_fault, access_fault);
    if (page_fault) return 2;
    low = mem_read_halfword({ppn, pc[PAGE_OFFSET_WIDTH-1:0]});
    return (low[1:0] == 2'b11) ? 4 : 2;
  endfunction

  // ---------------------------------------------------------------------
  // Comparison

  function automatic string reg_text(input uop_reg_t operand);
    /*verilator no_inline_task*/
    return $sformatf("%s%s%0d", operand.valid ? "" : "-", operand.fp ? "f" : "x", operand.index);
  endfunction

  function automatic bit compare_uop(input uop_t got, input uop_t exp, output string diff);
    /*verilator no_inline_task*/
    uop_t want;
    want = exp;
    if (!want.trap && want.op == OP_JAL) begin
      want.pred_taken = 1'b1;
      want.pred_target = want.pc + PC_WIDTH'(signed'(want.imm));
    end
    diff = "";
    if (got.pc !== want.pc) diff = {diff, $sformatf(" pc exp=%h got=%h", want.pc, got.pc)};
    if (got.compressed !== want.compressed)
      diff = {diff, $sformatf(" compressed exp=%b got=%b", want.compressed, got.compressed)};
    if (got.inst !== want.inst) diff = {diff, $sformatf(" inst exp=%h got=%h", want.inst, got.inst)};
    if (got.op !== want.op) diff = {diff, $sformatf(" op exp=%0d got=%0d", want.op, got.op)};
    if (got.fn !== want.fn) diff = {diff, $sformatf(" fn exp=%0d got=%0d", want.fn, got.fn)};
    if (got.word !== want.word) diff = {diff, $sformatf(" word exp=%b got=%b", want.word, got.word)};
    if (got.use_imm !== want.use_imm)
      diff = {diff, $sformatf(" use_imm exp=%b got=%b", want.use_imm, got.use_imm)};
    if (got.rd !== want.rd) diff = {diff, $sformatf(" rd exp=%s got=%s", reg_text(want.rd), reg_text(got.rd))};
    if (got.rs1 !== want.rs1)
      diff = {diff, $sformatf(" rs1 exp=%s got=%s", reg_text(want.rs1), reg_text(got.rs1))};
    if (got.rs2 !== want.rs2)
      diff = {diff, $sformatf(" rs2 exp=%s got=%s", reg_text(want.rs2), reg_text(got.rs2))};
    if (got.rs3 !== want.rs3)
      diff = {diff, $sformatf(" rs3 exp=%s got=%s", reg_text(want.rs3), reg_text(got.rs3))};
    if (got.imm !== want.imm) diff = {diff, $sformatf(" imm exp=%h got=%h", want.imm, got.imm)};
    if (got.cfi !== want.cfi) diff = {diff, $sformatf(" cfi exp=%0d got=%0d", want.cfi, got.cfi)};
    if (got.pred_taken !== want.pred_taken)
      diff = {diff, $sformatf(" pred_taken exp=%b got=%b", want.pred_taken, got.pred_taken)};
    if (got.pred_target !== want.pred_target)
      diff = {diff, $sformatf(" pred_target exp=%h got=%h", want.pred_target, got.pred_target)};
    if (got.trap !== want.trap) diff = {diff, $sformatf(" trap exp=%b got=%b", want.trap, got.trap)};
    if (got.trap_cause !== want.trap_cause)
      diff = {diff, $sformatf(" trap_cause exp=%0d got=%0d", want.trap_cause, got.trap_cause)};
    if (got.tval !== want.tval) diff = {diff, $sformatf(" tval exp=%h got=%h", want.tval, got.tval)};
    return diff == "";
  endfunction

  // ---------------------------------------------------------------------
  // Predictor sets, tags and parity

  // BTB set of the window of pc, as a block that starts at start_pc reads it
  function automatic logic [9:0] reference_btb_set(input logic [PC_WIDTH-1:0] start_pc,
                                                   input logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [9:0] set;
    set = pc[14:5];
    if (pc[PC_WIDTH-1:5] == start_pc[PC_WIDTH-1:5]) set[9] = set[9] ^ start_pc[4];
    return set;
  endfunction

  // Set B from set A and the start half: the first-half set of the next window
  function automatic logic [9:0] reference_btb_next_set(input logic [9:0] set_a, input logic start_half);
    /*verilator no_inline_task*/
    logic [9:0] window_set;
    window_set = set_a;
    window_set[9] = window_set[9] ^ start_half;
    return window_set + 10'd1;
  endfunction

  function automatic logic [11:0] reference_btb_tag(input logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [11:0] tag;
    tag = pc[26:15] ^ pc[38:27];
    tag[11] = tag[11] ^ pc[14];
    return tag;
  endfunction

  // Parity bit that makes the bits and itself XOR to zero
  function automatic logic even_parity(input logic [127:0] bits);
    /*verilator no_inline_task*/
    return ^bits;
  endfunction

  // History length of tagged table 1 to 4
  function automatic int unsigned tagged_history_length(input int unsigned table_number);
    /*verilator no_inline_task*/
    case (table_number)
      1: return 5;
      2: return 15;
      3: return 44;
      4: return 130;
      default: return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Committed-PC trace

  function automatic bit load_trace(input string file);
    /*verilator no_inline_task*/
    int fd;
    string line;
    int line_number;
    trace_pcs.delete();
    fd = $fopen(file, "r");
    if (fd == 0) begin
      $error("kh_ref_pkg: cannot open trace %s", file);
      return 0;
    end
    line_number = 0;
    while ($fgets(line, fd) > 0) begin
      logic [63:0] value;
      int digits;
      line_number++;
      value = '0;
      digits = 0;
      for (int i = 0; i < line.len(); i++) begin
        byte c;
        c = line.getc(i);
        if (c == 8'd10 || c == 8'd13 || c == " ") continue;
        if (hex_digit(c) < 0 || digits == 16) begin
          $error("kh_ref_pkg: %s line %0d cannot be parsed: %s", file, line_number, line);
          $fclose(fd);
          return 0;
        end
        value = (value << 4) | 64'(hex_digit(c));
        digits++;
      end
      if (digits != 0) trace_pcs.push_back(value[PC_WIDTH-1:0]);
    end
    $fclose(fd);
    return 1;
  endfunction

  function automatic int trace_size();
    /*verilator no_inline_task*/
    return trace_pcs.size();
  endfunction

  function automatic logic [PC_WIDTH-1:0] trace_pc(input int i);
    /*verilator no_inline_task*/
    if (i < 0 || i >= trace_pcs.size()) return '0;
    return trace_pcs[i];
  endfunction

endpackage
