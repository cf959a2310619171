// Reference model self-test

module tb;
  import kh_pkg::*;
  import kh_ref_pkg::*;

  int unsigned checks;
  int unsigned failures;

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL %s", what);
    end
  endtask

  // Write a 16- or 32-bit instruction at a physical address
  task automatic put(input logic [PA_WIDTH-1:0] pa, input logic [31:0] bits);
    mem_write_byte(pa, bits[7:0]);
    mem_write_byte(pa + 1, bits[15:8]);
    if (bits[1:0] == 2'b11) begin
      mem_write_byte(pa + 2, bits[23:16]);
      mem_write_byte(pa + 3, bits[31:24]);
    end
  endtask

  // Expected trap of a fetch fault, from the trap rules
  task automatic expect_fetch_trap(input logic [PC_WIDTH-1:0] pc, input trap_cause_e cause,
                                   input logic [PC_WIDTH-1:0] tval, input string what);
    uop_t uop;
    uop = expected_uop(pc);
    expect_true(uop.trap && uop.op == OP_TRAP && uop.trap_cause == cause && uop.tval == tval &&
                uop.inst == 0 && !uop.compressed && uop.pc == pc && uop.rd == 0 && uop.imm == 0,
                $sformatf("%s: trap=%b cause=%0d tval=%h inst=%h", what, uop.trap, uop.trap_cause, uop.tval,
                          uop.inst));
  endtask

  task automatic test_decode_examples();
    uop_t uop;
    string diff;

    // JAL x1 with a negative offset: call, followed at its target
    uop = decode(40'h80_0000_1000, 32'hff5ff0ef);
    expect_true(uop.op == OP_JAL && uop.cfi == CFI_CALL && uop.imm == 32'hffff_fff4 && uop.rd == 7'h41,
                "jal x1, -12");
    expect_true(!compare_uop(uop, uop, diff), "compare_uop demands pred_taken for JAL");
    uop.pred_taken = 1;
    uop.pred_target = 40'h80_0000_0ff4;
    expect_true(compare_uop(uop, uop, diff), {"compare_uop accepts a followed JAL:", diff});

    // C.JR ra is a return, C.JALR t0 an indirect call
    uop = decode(40'h1000, 32'h8082);
    expect_true(uop.op == OP_JALR && uop.cfi == CFI_RETURN && uop.compressed && uop.inst == 32'h0000_8067,
                "c.jr ra");
    uop = decode(40'h1000, 32'h9282);
    expect_true(uop.cfi == CFI_CALL_INDIRECT && uop.inst == 32'h0002_80e7, "c.jalr t0");

    // C.ADDI16SP -64 and C.LUI with a negative immediate
    uop = decode(40'h1000, 32'h7139);
    expect_true(uop.inst == 32'hfc01_0113 && uop.imm == 32'hffff_ffc0, "c.addi16sp -64");
    uop = decode(40'h1000, 32'h7efd);
    expect_true(uop.op == OP_LUI && uop.inst == 32'hfffff_eb7 && uop.imm == 32'hffff_f000, "c.lui x29, 0xfffff");

    // Reserved and illegal encodings
    uop = decode(40'h1000, 32'h0000);
    expect_true(uop.trap && uop.trap_cause == CAUSE_ILLEGAL && uop.tval == 0 && uop.compressed, "all-zero halfword");
    uop = decode(40'h1000, 32'h6101);
    expect_true(uop.trap && uop.tval == 40'h6101 && uop.inst == 32'h6101, "c.addi16sp 0");
    uop = decode(40'h1000, 32'h0173_e8d3);
    expect_true(uop.trap && uop.tval == 40'h0173_e8d3, "fadd.s with rounding mode 6");
    uop = decode(40'h1000, 32'h0000_001f);
    expect_true(uop.trap && !uop.compressed, "48-bit prefix");
    uop = decode(40'h1000, 32'h0000_7053);
    expect_true(!uop.trap && uop.op == OP_FP_OP && uop.fn == 0, "fadd.s with dynamic rounding");
    uop = decode(40'h1000, 32'hffff_8f8f);
    expect_true(!uop.trap && uop.op == OP_FENCE && uop.rd == 0 && uop.rs1 == 0,
                "fence with every field set");

    // CSR immediate forms carry the immediate in rs1.index
    uop = decode(40'h1000, 32'h3401_d073);
    expect_true(uop.op == OP_CSR && uop.fn == 5 && uop.rs1 == 7'h03 && uop.imm == 32'h340 && uop.rd == 7'h40,
                "csrrwi x0, mscratch, 3");
  endtask

  task automatic test_world();
    logic [255:0] data;
    l1i_status_e [CHUNK_COUNT-1:0] status;
    logic access_fault;
    logic [PPN_WIDTH-1:0] ppn;
    logic page_fault;
    logic translation_access_fault;
    uop_t uop;

    world_reset();

    // Bare mode: the PC is the physical address
    put(40'h00_8000_0000, 32'h0000_0513);
    put(40'h00_8000_0004, 32'h4505);
    expect_true(instruction_length(40'h00_8000_0000) == 4 && instruction_length(40'h00_8000_0004) == 2,
                "instruction lengths");
    uop = expected_uop(40'h00_8000_0004);
    expect_true(!uop.trap && uop.compressed && uop.inst == 32'h0010_0513, "c.li a0, 1 in memory");

    // Transient faults are seen once by l1i_read and never by expected_uop
    put(40'h00_8000_0008, 32'h0000_0013);
    set_chunk_status(40'h00_8000_0008, L1I_POISON, 0);
    set_window_access_fault(40'h00_8000_0010, 0);
    uop = expected_uop(40'h00_8000_0008);
    expect_true(!uop.trap, "transient poison is not an expected trap");
    l1i_read(40'h00_8000_0000, data, status, access_fault);
    expect_true(status[1] == L1I_POISON && status[0] == L1I_OK && access_fault && data[31:0] == 32'h0000_0513,
                "first read returns the transient faults");
    l1i_read(40'h00_8000_0000, data, status, access_fault);
    expect_true(status[1] == L1I_OK && !access_fault, "second read is clean");

    // Persistent faults in priority order within a halfword
    set_chunk_status(40'h00_8000_0000, L1I_UNCORRECTABLE, 1);
    expect_fetch_trap(40'h00_8000_0000, CAUSE_HARDWARE_ERROR, 40'h00_8000_0000, "persistent uncorrectable");
    set_chunk_status(40'h00_8000_0000, L1I_CORRECTED, 1);
    uop = expected_uop(40'h00_8000_0000);
    expect_true(!uop.trap, "corrected data is used");
    set_window_access_fault(40'h00_8000_0000, 1);
    expect_fetch_trap(40'h00_8000_0000, CAUSE_FETCH_ACCESS, 40'h00_8000_0000, "window access fault");
    l1i_read(40'h00_8000_0000, data, status, access_fault);
    l1i_read(40'h00_8000_0000, data, status, access_fault);
    expect_true(access_fault, "persistent access fault stays");
    clear_faults(40'h00_8000_0000, 4);
    uop = expected_uop(40'h00_8000_0000);
    expect_true(!uop.trap, "repaired window");

    // A 32-bit instruction straddling into a faulting page faults on its second halfword
    translation_on = 1;
    map_page(28'h0_0001, 28'h008_0000, 0, 0);
    put(40'h00_8000_0ffe, 32'h0000_0513);
    expect_fetch_trap(40'h00_0000_1ffe, CAUSE_FETCH_PAGE, 40'h00_0000_2000, "straddle into an unmapped page");
    map_page(28'h0_0002, 28'h009_0000, 0, 1);
    expect_fetch_trap(40'h00_0000_1ffe, CAUSE_FETCH_ACCESS, 40'h00_0000_2000, "straddle into an access fault");
    set_chunk_status(40'h00_8000_0ff8, L1I_POISON, 1);
    expect_fetch_trap(40'h00_0000_1ffe, CAUSE_HARDWARE_ERROR, 40'h00_0000_1ffe, "first halfword decides");
    map_page(28'h0_0001, 28'h008_0000, 1, 1);
    expect_fetch_trap(40'h00_0000_1ffe, CAUSE_FETCH_PAGE, 40'h00_0000_1ffe, "page fault before access fault");
    translate(40'h00_0000_2abc, ppn, page_fault, translation_access_fault);
    expect_true(ppn == 28'h009_0000 && !page_fault && translation_access_fault, "translate");
    world_reset();
  endtask

  // Predictor sets, tags and parity from the prediction document's examples
  task automatic test_predictor_functions();
    logic [PC_WIDTH-1:0] start_pc;

    // Set A takes the start half into bit 9, set B is the next window's first-half set
    expect_true(reference_btb_set(40'h1000, 40'h1000) == 10'h080, "set A of a first-half start");
    expect_true(reference_btb_set(40'h1010, 40'h1010) == 10'h280, "set A of a second-half start");
    expect_true(reference_btb_set(40'h1010, 40'h1002) == 10'h280, "start window read from the second half");
    expect_true(reference_btb_set(40'h1010, 40'h1020) == 10'h081, "next window carries no start half");
    expect_true(reference_btb_set(40'h1010, 40'h1040) == 10'h082, "other window carries no start half");
    expect_true(reference_btb_next_set(10'h080, 1'b0) == 10'h081, "set B of a first-half start");
    expect_true(reference_btb_next_set(10'h280, 1'b1) == 10'h081, "set B of a second-half start");
    expect_true(reference_btb_next_set(10'h1ff, 1'b1) == 10'h000, "set B wraps at the last window");
    for (int trial = 0; trial < 1000; trial++) begin
      start_pc = {$urandom, $urandom} & ~PC_WIDTH'(1);
      if (reference_btb_next_set(reference_btb_set(start_pc, start_pc), start_pc[4]) !=
          reference_btb_set(start_pc, window_base(start_pc) + PC_WIDTH'(WINDOW_BYTES))) begin
        expect_true(0, $sformatf("set B of start %h", start_pc));
        break;
      end
    end

    // Two windows that meet in one set through different halves differ in tag
    expect_true(reference_btb_tag(40'h00_0000_8000) == 12'h001, "tag takes pc[15]");
    expect_true(reference_btb_tag(40'h00_0800_0000) == 12'h001, "tag folds pc[27] onto pc[15]");
    expect_true(reference_btb_tag(40'h00_0400_4000) == 12'h000, "tag folds pc[14] and pc[26] into bit 11");
    expect_true(reference_btb_tag(40'h80_0000_3fff) == 12'h000, "tag ignores pc[39] and pc[13:0]");
    expect_true(reference_btb_set(40'h2000, 40'h2000) == reference_btb_set(40'h6010, 40'h6010) &&
                reference_btb_tag(40'h2000) != reference_btb_tag(40'h6010), "aliasing halves differ in tag");

    expect_true(!even_parity(2'b11) && even_parity(2'b10) && !even_parity('0), "even parity");
    expect_true(tagged_history_length(1) == 5 && tagged_history_length(2) == 15 && tagged_history_length(3) == 44 &&
                tagged_history_length(4) == 130, "tagged history lengths");
  endtask

  // Every traced instruction decodes, and the trace follows the control flow
  task automatic test_kernel(input string directory, input string name);
    int unsigned bad;
    bad = 0;
    world_reset();
    expect_true(load_image({directory, "/", name, ".hex"}), {"load image of ", name});
    expect_true(load_trace({directory, "/", name, ".trace"}), {"load trace of ", name});
    expect_true(trace_size() > 0, {"trace of ", name, " is not empty"});
    for (int i = 0; i < trace_size(); i++) begin
      uop_t uop;
      logic [PC_WIDTH-1:0] pc;
      logic [PC_WIDTH-1:0] fall_through;
      pc = trace_pc(i);
      uop = expected_uop(pc);
      fall_through = pc + PC_WIDTH'(uop.compressed ? 2 : 4);
      if (uop.trap) begin
        bad++;
        if (bad <= 5) $display("FAIL %s: trap at %h cause %0d", name, pc, uop.trap_cause);
      end else if (i + 1 < trace_size()) begin
        logic [PC_WIDTH-1:0] next;
        next = trace_pc(i + 1);
        if ((uop.cfi == CFI_NONE && next != fall_through) ||
            (uop.op == OP_JAL && next != pc + PC_WIDTH'(signed'(uop.imm))) ||
            (uop.op == OP_BRANCH && next != fall_through && next != pc + PC_WIDTH'(signed'(uop.imm)))) begin
          bad++;
          if (bad <= 5) $display("FAIL %s: %h (%s) followed by %h", name, pc, instruction_name(uop.inst), next);
        end
      end
    end
    checks++;
    if (bad != 0) failures++;
    $display("%s: %0d traced instructions, %0d inconsistent", name, trace_size(), bad);
  endtask

  initial begin
    string kernel_dir;
    static string names[4] = '{"conv_int8", "fir", "quicksort", "kalman"};
    checks = 0;
    failures = 0;
    test_decode_examples();
    $display("decode examples done");
    test_world();
    $display("world checks done");
    test_predictor_functions();
    $display("predictor function checks done");
    if ($value$plusargs("kernel_dir=%s", kernel_dir)) begin
      foreach (names[i]) test_kernel(kernel_dir, names[i]);
    end else begin
      failures++;
      $display("FAIL no +kernel_dir given, kernel traces not checked");
    end
    $display("%0d checks, %0d failures", checks, failures);
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("reference model self-test failures: %0d", failures);
    end
    $finish;
  end

endmodule
