// FTQ history and return stack repair

module kh_ftq_repair
  import kh_pkg::*;
  import kh_bpu_pkg::*;
(
    // Back-end redirect
    input logic                            backend_valid,
    input logic      [FTQ_INDEX_WIDTH-1:0] backend_index,
    input logic      [       PC_WIDTH-1:0] backend_pc,
    input logic                            backend_compressed,
    input cfi_kind_e                       backend_cfi,
    input logic                            backend_taken,

    // Decoder redirect and the end of its source uop
    input logic [FTQ_INDEX_WIDTH-1:0] decoder_index,
    input logic [       PC_WIDTH-1:0] decoder_pc,
    input logic [FTQ_INDEX_WIDTH-1:0] source_index,
    input logic [       PC_WIDTH-1:0] source_end,

    // Redirect class
    input logic truncate,
    input logic truncate_backend,
    input logic truncate_branch,
    input logic source_call_taken,
    input logic source_call,

    // Entry fields that the repair reads
    input logic entry_start_window[FTQ_DEPTH],
    input logic [BRANCH_SLOTS-1:0] entry_branch_valid[FTQ_DEPTH],
    input logic [BRANCH_SLOTS-1:0][BLOCK_HALFWORD_WIDTH-1:0] entry_branch_offset[FTQ_DEPTH],
    input ghist_t entry_ghist[FTQ_DEPTH],
    input ras_checkpoint_t entry_ras[FTQ_DEPTH],

    output bpu_repair_t ftq_bpu_repair
);

  // Decode the redirect entries one-hot
  logic [FTQ_DEPTH-1:0] backend_entry;
  logic [FTQ_DEPTH-1:0] decoder_entry;
  logic [FTQ_DEPTH-1:0] source_entry;
  logic [FTQ_DEPTH-1:0] truncate_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      backend_entry[entry] = backend_index == FTQ_INDEX_WIDTH'(entry);
      decoder_entry[entry] = decoder_index == FTQ_INDEX_WIDTH'(entry);
      source_entry[entry]  = source_index == FTQ_INDEX_WIDTH'(entry);
    end
  end

  assign truncate_entry = backend_valid ? backend_entry : decoder_entry;

  // Count the branch slots before X in every entry, for both redirect PCs. The back-end port
  // arrives late in the cycle, so the compares run in parallel with the index decode and the
  // valid picks between the two counts only after the entry select.
  logic [FTQ_DEPTH-1:0] backend_none_before;
  logic [FTQ_DEPTH-1:0] backend_one_before;
  logic [FTQ_DEPTH-1:0] backend_both_before;
  logic [FTQ_DEPTH-1:0] decoder_none_before;
  logic [FTQ_DEPTH-1:0] decoder_one_before;
  logic [FTQ_DEPTH-1:0] decoder_both_before;

  always_comb begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      logic [BLOCK_HALFWORD_WIDTH-1:0] backend_position;
      logic [BLOCK_HALFWORD_WIDTH-1:0] decoder_position;
      logic [        BRANCH_SLOTS-1:0] backend_before;
      logic [        BRANCH_SLOTS-1:0] decoder_before;
      backend_position = {
        backend_pc[WINDOW_OFFSET_WIDTH] ^ entry_start_window[entry],
        backend_pc[WINDOW_OFFSET_WIDTH-1:1]
      };
      decoder_position = {
        decoder_pc[WINDOW_OFFSET_WIDTH] ^ entry_start_window[entry],
        decoder_pc[WINDOW_OFFSET_WIDTH-1:1]
      };
      for (int unsigned slot = 0; slot < BRANCH_SLOTS; slot++) begin
        backend_before[slot] = entry_branch_valid[entry][slot] &&
            entry_branch_offset[entry][slot] < backend_position;
        decoder_before[slot] = entry_branch_valid[entry][slot] &&
            entry_branch_offset[entry][slot] < decoder_position;
      end
      backend_none_before[entry] = backend_before == 2'b00;
      backend_one_before[entry]  = ^backend_before;
      backend_both_before[entry] = backend_before == 2'b11;
      decoder_none_before[entry] = decoder_before == 2'b00;
      decoder_one_before[entry]  = ^decoder_before;
      decoder_both_before[entry] = decoder_before == 2'b11;
    end
  end

  // Shift a zero per slot before X, then X's direction; two slots before X leave X out. Every
  // entry shifts its own checkpoint by 0, 1 or 2 positions, and the one-hot entry select comes
  // last. The counts start at the late back-end port, and this puts their wide shift select in
  // parallel with the wide entry select instead of after it.
  logic [FTQ_DEPTH-1:0] entry_shift_none;
  logic [FTQ_DEPTH-1:0] entry_shift_one;
  logic [FTQ_DEPTH-1:0] entry_shift_two;
  logic [FTQ_DEPTH-1:0] entry_shift_bit;

  always_comb begin
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      logic none_before;
      logic one_before;
      logic both_before;
      none_before = backend_valid ? backend_none_before[entry] : decoder_none_before[entry];
      one_before = backend_valid ? backend_one_before[entry] : decoder_one_before[entry];
      both_before = backend_valid ? backend_both_before[entry] : decoder_both_before[entry];
      entry_shift_none[entry] = none_before && !truncate_branch;
      entry_shift_one[entry] = (none_before && truncate_branch) || (one_before && !truncate_branch);
      entry_shift_two[entry] = both_before || (one_before && truncate_branch);
      entry_shift_bit[entry] = truncate_branch && backend_taken && !both_before;
    end
  end

  // Select the shifted checkpoint with an AND-OR tree
  ghist_t repair_ghist;

  always_comb begin
    repair_ghist = '0;
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      ghist_t shifted;
      shifted = ({GHIST_LENGTH{entry_shift_none[entry]}} & entry_ghist[entry]) |
          ({GHIST_LENGTH{entry_shift_one[entry]}} & {entry_ghist[entry][GHIST_LENGTH-2:0], 1'b0}) |
          ({GHIST_LENGTH{entry_shift_two[entry]}} & {entry_ghist[entry][GHIST_LENGTH-3:0], 2'b00});
      shifted[0] = shifted[0] || entry_shift_bit[entry];
      repair_ghist |= shifted & {GHIST_LENGTH{truncate_entry[entry]}};
    end
  end

  // Name the shift of X's entry for the checkers
  /* verilator lint_off UNUSEDSIGNAL */
  history_shift_e repair_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (|(truncate_entry & entry_shift_two)) begin
      repair_shift = |(truncate_entry & entry_shift_bit) ? HISTORY_ZERO_ONE : HISTORY_ZERO_ZERO;
    end else if (|(truncate_entry & entry_shift_one)) begin
      repair_shift = |(truncate_entry & entry_shift_bit) ? HISTORY_ONE : HISTORY_ZERO;
    end else begin
      repair_shift = HISTORY_NONE;
    end
  end

  // Select the stack checkpoint, with the back-end valid last
  logic            [FTQ_DEPTH-1:0] repair_ras_entry;
  ras_checkpoint_t                 repair_ras;

  assign repair_ras_entry = backend_valid ? backend_entry :
      source_call_taken ? source_entry : decoder_entry;

  always_comb begin
    repair_ras = '0;
    for (int unsigned entry = 0; entry < FTQ_DEPTH; entry++) begin
      repair_ras |= entry_ras[entry] & {$bits(ras_checkpoint_t) {repair_ras_entry[entry]}};
    end
  end

  // Add the back-end instruction length with a parallel-prefix carry. A plain increment of the
  // window number maps to a ripple chain that starts at the late port.
  localparam int unsigned WINDOW_NUMBER_WIDTH = PC_WIDTH - WINDOW_OFFSET_WIDTH;

  logic [  WINDOW_OFFSET_WIDTH:0] backend_low;
  logic [WINDOW_NUMBER_WIDTH-1:0] backend_window;
  logic [WINDOW_NUMBER_WIDTH-1:0] backend_ones;
  logic [WINDOW_NUMBER_WIDTH-1:0] backend_carry;
  logic [           PC_WIDTH-1:0] backend_end;

  always_comb begin
    backend_low = {1'b0, backend_pc[WINDOW_OFFSET_WIDTH-1:0]} +
        (backend_compressed ? (WINDOW_OFFSET_WIDTH + 1)'(2) : (WINDOW_OFFSET_WIDTH + 1)'(4));
    backend_window = backend_pc[PC_WIDTH-1:WINDOW_OFFSET_WIDTH];

    // Form the all-ones prefix of the window number, span doubling each level
    backend_ones = backend_window;
    for (int unsigned span = 1; span < WINDOW_NUMBER_WIDTH; span = span * 2) begin
      logic [WINDOW_NUMBER_WIDTH-1:0] ones_next;
      ones_next = backend_ones;
      for (int unsigned bit_index = span; bit_index < WINDOW_NUMBER_WIDTH; bit_index++) begin
        ones_next[bit_index] = backend_ones[bit_index] && backend_ones[bit_index-span];
      end
      backend_ones = ones_next;
    end

    backend_carry = {backend_ones[WINDOW_NUMBER_WIDTH-2:0], 1'b1} &
        {WINDOW_NUMBER_WIDTH{backend_low[WINDOW_OFFSET_WIDTH]}};
    backend_end = {backend_window ^ backend_carry, backend_low[WINDOW_OFFSET_WIDTH-1:0]};
  end

  // Restore the checkpoints, pushing for a mispredicted call or a call the decoder took, and
  // popping for a mispredicted return
  always_comb begin
    ftq_bpu_repair.restore = truncate;
    ftq_bpu_repair.ghist = repair_ghist;
    ftq_bpu_repair.ras.checkpoint = repair_ras;
    ftq_bpu_repair.ras.push = source_call ||
        (truncate_backend && backend_cfi inside {CFI_CALL, CFI_CALL_INDIRECT});
    ftq_bpu_repair.ras.pop = truncate_backend && backend_cfi == CFI_RETURN;
    ftq_bpu_repair.ras.push_address = source_call ? source_end : backend_end;
  end

endmodule
