// Return stack

module kh_ras
  import kh_pkg::*;
  import kh_bpu_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Maintenance
    input  array_maint_t  safety_ras_maint,
    output array_report_t ras_safety_report,

    // Top of stack and pointer before the P2 block's update
    output ras_checkpoint_t ras_bpu_checkpoint_p2,

    // Update by the P2 block, dropped by a restart in the same cycle
    input logic                bpu_ras_update_valid_p2,
    input logic                bpu_ras_update_drop_p2,
    input logic                bpu_ras_push_p2,
    input logic                bpu_ras_pop_p2,
    input logic [PC_WIDTH-1:0] bpu_ras_push_address_p2,

    // Repair with a restart
    input logic        bpu_ras_repair_valid,
    input ras_repair_t bpu_ras_repair
);

  typedef logic [RAS_POINTER_WIDTH-1:0] ras_pointer_t;

  typedef logic [RAS_ENTRIES-1:0] entry_mask_t;

  ras_entry_t   entry_q   [RAS_ENTRIES];
  ras_pointer_t pointer_q;

  // Maintenance port; while offline the top reads as empty and no entry is written
  localparam int unsigned ENTRY_WIDTH = $bits(ras_entry_t);

  logic                                            maint_offline;
  entry_mask_t                                     maint_write;
  entry_mask_t                                     maint_clear;
  logic         [ENTRY_WIDTH-1:0]                  maint_write_entry;
  logic         [RAS_ENTRIES-1:0][ENTRY_WIDTH-1:0] entry_bits;
  array_error_t                                    error_q;

  always_comb begin
    for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) entry_bits[entry] = entry_q[entry];
  end

  kh_flop_maint #(
      .ENTRIES(RAS_ENTRIES),
      .WIDTH  (ENTRY_WIDTH)
  ) u_maint (
      .clk        (clk),
      .rst_n      (rst_n),
      .maint      (safety_ras_maint),
      .error      (error_q),
      .report     (ras_safety_report),
      .entry      (entry_bits),
      .offline    (maint_offline),
      .write      (maint_write),
      .write_entry(maint_write_entry),
      .clear      (maint_clear)
  );

  // Read the top
  ras_entry_t top_entry;
  logic       top_error;

  assign top_entry                         = entry_q[pointer_q];
  assign top_error                         = ^top_entry;
  assign ras_bpu_checkpoint_p2.pointer     = pointer_q;
  assign ras_bpu_checkpoint_p2.top.valid   = top_entry.data.valid && !top_error && !maint_offline;
  assign ras_bpu_checkpoint_p2.top.address = top_entry.data.address;

  // A block leaving P2 reports a corrupt top, which is cleared unless a repair writes the stack
  logic update_valid;
  logic error_found;

  assign update_valid = bpu_ras_update_valid_p2 && !bpu_ras_update_drop_p2;
  assign error_found  = update_valid && top_error && !maint_offline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      error_q.valid    <= error_found;
      error_q.detected <= error_found ? ERROR_UNITS'(1) << pointer_q : '0;
    end
  end

  // Pick the new pointer and whether a repair pushes
  logic         pointer_load;
  ras_pointer_t pointer_next;
  logic         repair_push;
  ras_pointer_t restore_pointer;
  ras_pointer_t update_push_pointer;
  ras_pointer_t repair_push_pointer;

  assign restore_pointer     = bpu_ras_repair.checkpoint.pointer;
  assign update_push_pointer = pointer_q + 1'b1;
  assign repair_push_pointer = restore_pointer + 1'b1;

  always_comb begin
    pointer_load = 1'b0;
    pointer_next = pointer_q;
    repair_push  = 1'b0;
    if (bpu_ras_repair_valid) begin
      pointer_load = 1'b1;
      if (bpu_ras_repair.push) begin
        pointer_next = repair_push_pointer;
        repair_push  = 1'b1;
      end else if (bpu_ras_repair.pop) begin
        pointer_next = restore_pointer - 1'b1;
      end else begin
        pointer_next = restore_pointer;
      end
    end else if (update_valid && bpu_ras_push_p2) begin
      pointer_load = 1'b1;
      pointer_next = update_push_pointer;
    end else if (update_valid && bpu_ras_pop_p2) begin
      pointer_load = 1'b1;
      pointer_next = pointer_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (pointer_load) begin
      pointer_q <= pointer_next;
    end
  end

  // Form the written entries with their parity
  // A repair writes the checkpoint's top back and can push above it in the same cycle, so up to
  // two entries are written, always at different pointers.
  ras_entry_t restore_entry;
  ras_entry_t update_push_entry;
  ras_entry_t repair_push_entry;

  always_comb begin
    restore_entry.data             = bpu_ras_repair.checkpoint.top;
    restore_entry.parity           = ras_parity(restore_entry.data);
    update_push_entry.data.valid   = 1'b1;
    update_push_entry.data.address = bpu_ras_push_address_p2[PC_WIDTH-1:1];
    update_push_entry.parity       = ras_parity(update_push_entry.data);
    repair_push_entry.data.valid   = 1'b1;
    repair_push_entry.data.address = bpu_ras_repair.push_address[PC_WIDTH-1:1];
    repair_push_entry.parity       = ras_parity(repair_push_entry.data);
  end

  // Drop the stack writes while offline; the pointer still moves
  logic restore_store;
  logic repair_push_store;
  logic update_push_store;
  logic update_clear;

  assign restore_store     = bpu_ras_repair_valid && !maint_offline;
  assign repair_push_store = repair_push && !maint_offline;
  assign update_push_store = !bpu_ras_repair_valid && bpu_ras_update_valid_p2 && bpu_ras_push_p2 &&
      !maint_offline;
  assign update_clear = !bpu_ras_repair_valid && bpu_ras_update_valid_p2 && top_error &&
      !maint_offline;

  // Store the entries; a maintenance request takes the entry over the stack writes
  // The restart arrives late in the cycle, so it drops the P2 block's push or error clear in the
  // last select of each entry rather than in the update valid. Reset leaves the all-zero entry,
  // which is a clean empty one.
  ras_entry_t                   entry_kept         [RAS_ENTRIES];
  ras_entry_t                   entry_update       [RAS_ENTRIES];
  logic       [RAS_ENTRIES-1:0] entry_update_select;

  always_comb begin
    for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) begin
      entry_kept[entry] = entry_q[entry];
      if (maint_write[entry]) begin
        entry_kept[entry] = ras_entry_t'(maint_write_entry);
      end else if (maint_clear[entry]) begin
        entry_kept[entry] = '0;
      end else if (repair_push_store && repair_push_pointer == RAS_POINTER_WIDTH'(entry)) begin
        entry_kept[entry] = repair_push_entry;
      end else if (restore_store && restore_pointer == RAS_POINTER_WIDTH'(entry)) begin
        entry_kept[entry] = restore_entry;
      end

      entry_update[entry] = '0;
      entry_update_select[entry] = 1'b0;
      if (!maint_write[entry] && !maint_clear[entry]) begin
        if (update_push_store && update_push_pointer == RAS_POINTER_WIDTH'(entry)) begin
          entry_update[entry] = update_push_entry;
          entry_update_select[entry] = 1'b1;
        end else if (update_clear && pointer_q == RAS_POINTER_WIDTH'(entry)) begin
          entry_update_select[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) entry_q[entry] <= '0;
    end else begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) begin
        entry_q[entry] <= entry_update_select[entry] && !bpu_ras_update_drop_p2 ?
            entry_update[entry] : entry_kept[entry];
      end
    end
  end

  // Return addresses are halfword aligned
  logic unused_address_bits;

  assign unused_address_bits = bpu_ras_push_address_p2[0] ^ bpu_ras_repair.push_address[0];

endmodule
