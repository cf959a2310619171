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

  ras_entry_t   entry_q   [RAS_ENTRIES];
  ras_pointer_t pointer_q;

  // Read the top
  ras_entry_t   top_entry;

  assign top_entry                         = entry_q[pointer_q];
  assign ras_bpu_checkpoint_p2.pointer     = pointer_q;
  assign ras_bpu_checkpoint_p2.top.valid   = top_entry.data.valid && !(^top_entry);
  assign ras_bpu_checkpoint_p2.top.address = top_entry.data.address;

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

  // Reset leaves the all-zero entry, which is a clean empty one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) entry_q[entry] <= '0;
    end else begin
      for (int unsigned entry = 0; entry < RAS_ENTRIES; entry++) begin
        if (push_write && push_pointer == RAS_POINTER_WIDTH'(entry)) begin
          entry_q[entry] <= push_entry;
        end else if (restore_write && restore_pointer == RAS_POINTER_WIDTH'(entry)) begin
          entry_q[entry] <= restore_entry;
        end
      end
    end
  end

  // Return addresses are halfword aligned
  logic unused_address_bits;

  assign unused_address_bits = bpu_ras_push_address_p2[0] ^ bpu_ras_repair.push_address[0];

  // Maintenance port idle
  logic unused_maint;

  assign unused_maint = ^{safety_ras_maint};

  assign ras_safety_report = '0;

endmodule
