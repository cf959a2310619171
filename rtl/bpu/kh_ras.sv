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

    // Update by the P2 block
    input logic                bpu_ras_update_valid_p2,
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
  logic error_found;
  logic error_clear;

  assign error_found = bpu_ras_update_valid_p2 && top_error && !maint_offline;
  assign error_clear = error_found && !bpu_ras_repair_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      error_q.valid    <= error_found;
      error_q.detected <= error_found ? ERROR_UNITS'(1) << pointer_q : '0;
    end
  end

  // Pick the new pointer and the entries to write
  // A repair writes the checkpoint's top back and can push above it in the same cycle, so up to
  // two entries are written, always at different pointers.
  logic                            pointer_load;
  ras_pointer_t                    pointer_next;
  logic                            restore_write;
  ras_pointer_t                    restore_pointer;
  ras_data_t                       restore_data;
  logic                            push_write;
  ras_pointer_t                    push_pointer;
  logic         [TARGET_WIDTH-1:0] push_address;

  assign restore_pointer = bpu_ras_repair.checkpoint.pointer;
  assign restore_data    = bpu_ras_repair.checkpoint.top;

  always_comb begin
    pointer_load  = 1'b0;
    pointer_next  = pointer_q;
    restore_write = 1'b0;
    push_write    = 1'b0;
    push_pointer  = pointer_q + 1'b1;
    push_address  = bpu_ras_push_address_p2[PC_WIDTH-1:1];
    if (bpu_ras_repair_valid) begin
      pointer_load  = 1'b1;
      restore_write = 1'b1;
      push_pointer  = restore_pointer + 1'b1;
      push_address  = bpu_ras_repair.push_address[PC_WIDTH-1:1];
      if (bpu_ras_repair.push) begin
        pointer_next = push_pointer;
        push_write   = 1'b1;
      end else if (bpu_ras_repair.pop) begin
        pointer_next = restore_pointer - 1'b1;
      end else begin
        pointer_next = restore_pointer;
      end
    end else if (bpu_ras_update_valid_p2 && bpu_ras_push_p2) begin
      pointer_load = 1'b1;
      pointer_next = push_pointer;
      push_write   = 1'b1;
    end else if (bpu_ras_update_valid_p2 && bpu_ras_pop_p2) begin
      pointer_load = 1'b1;
      pointer_next = pointer_q - 1'b1;
    end
  end

  // Add the parity to the written entries
  ras_entry_t restore_entry;
  ras_entry_t push_entry;

  always_comb begin
    restore_entry.data      = restore_data;
    restore_entry.parity    = ras_parity(restore_data);
    push_entry.data.valid   = 1'b1;
    push_entry.data.address = push_address;
    push_entry.parity       = ras_parity(push_entry.data);
  end

  // Store the pointer and the entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (pointer_load) begin
      pointer_q <= pointer_next;
    end
  end

  // Drop the stack writes while offline; the pointer still moves
  logic push_store;
  logic restore_store;

  assign push_store    = push_write && !maint_offline;
  assign restore_store = restore_write && !maint_offline;

  // Store the entries; a maintenance request takes the entry over the stack writes
  // Reset leaves the all-zero entry, which is a clean empty one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) entry_q[entry] <= '0;
    end else begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) begin
        if (maint_write[entry]) begin
          entry_q[entry] <= ras_entry_t'(maint_write_entry);
        end else if (maint_clear[entry]) begin
          entry_q[entry] <= '0;
        end else if (push_store && push_pointer == RAS_POINTER_WIDTH'(entry)) begin
          entry_q[entry] <= push_entry;
        end else if (restore_store && restore_pointer == RAS_POINTER_WIDTH'(entry)) begin
          entry_q[entry] <= restore_entry;
        end else if (error_clear && pointer_q == RAS_POINTER_WIDTH'(entry)) begin
          entry_q[entry] <= '0;
        end
      end
    end
  end

  // Return addresses are halfword aligned
  logic unused_address_bits;

  assign unused_address_bits = bpu_ras_push_address_p2[0] ^ bpu_ras_repair.push_address[0];


endmodule
