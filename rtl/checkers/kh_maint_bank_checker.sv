// Maintained bank port checker

module kh_maint_bank_checker
  import kh_safety_pkg::*;
#(
    parameter int unsigned ROW_WIDTH = 8,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input array_maint_t                    unit_bank_maint,
    input logic                            bank_unit_request_ready,
    input logic                            unit_bank_request_taken,
    input logic                            bank_unit_response_valid,
    input maint_response_t                 bank_unit_response,
    input logic                            bank_unit_offline_ready,
    input array_error_t                    bank_unit_error,
    input logic                            unit_bank_lookup_valid_p0,
    input logic                            unit_bank_write_valid,
    input logic                            bank_unit_write_ready,
    input logic                            bank_ram_enable,
    input logic                            bank_ram_write_enable,
    input logic            [ROW_WIDTH-1:0] bank_ram_address,
    input logic            [    WIDTH-1:0] bank_ram_write_data,

    // Internal state
    input logic             request_targets,
    input logic             request_access,
    input logic             request_drop,
    input logic             request_offline,
    input logic             lookup_offline,
    input logic             lookup_read,
    input logic             write_offline,
    input logic             write_fire,
    input logic             bank_held,
    input logic             writeback_valid_q,
    input logic             lookup_read_q,
    input logic             copy_offline,
    input logic [WIDTH-1:0] copy_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  maint_request_t request;
  logic           request_taken;
  logic           read_taken;
  logic           scrub_taken;
  logic           scrub_written;

  assign request       = unit_bank_maint.request;
  assign request_taken = request_targets && unit_bank_request_taken;
  assign read_taken    = request_taken && request.op == MAINT_READ;
  assign scrub_taken   = request_taken && request.op == MAINT_SCRUB;
  assign scrub_written = scrub_taken && !request_drop;

  // Check unknowns after reset
  controls_known :
  assert property (!$isunknown(
      {
        bank_unit_request_ready,
        bank_unit_response_valid,
        bank_unit_offline_ready,
        bank_unit_error.valid,
        bank_unit_write_ready,
        bank_ram_enable
      }
  ));

  ram_access_known :
  assert property (bank_ram_enable |-> !$isunknown({bank_ram_write_enable, bank_ram_address}));

  // Check the port priority: one user a cycle, in the order of the specification
  one_user_a_cycle :
  assert property ($onehot0({writeback_valid_q, request_access, lookup_read, write_fire}));

  forced_waits_only_for_scrub :
  assert property (request.forced |-> bank_unit_request_ready == !bank_held);

  scrub_and_invalidate_wait_only_for_scrub :
  assert property (request.op == MAINT_SCRUB || request.op == MAINT_INVALIDATE |->
                   bank_unit_request_ready == !bank_held);

  idle_request_takes_idle_cycles :
  assert property (!request.forced && (request.op == MAINT_READ || request.op == MAINT_WRITE) |->
                   bank_unit_request_ready == (!bank_held &&
                   !(unit_bank_lookup_valid_p0 && !lookup_offline) &&
                   !(unit_bank_write_valid && !write_offline)));

  lookup_loses_only_to_maintenance :
  assert property (unit_bank_lookup_valid_p0 && !lookup_offline && !lookup_read |->
                   bank_held || request_access);

  offline_lookup_reads_nothing :
  assert property (unit_bank_lookup_valid_p0 && lookup_offline |-> !lookup_read);

  offline_write_taken_and_dropped :
  assert property (unit_bank_write_valid && write_offline |-> bank_unit_write_ready && !write_fire);

  write_waits_for_lookup :
  assert property (unit_bank_lookup_valid_p0 && !lookup_offline && !write_offline |->
                   !bank_unit_write_ready);

  // Check the scrub sequence: the bank is held until the write, two cycles after the read
  scrub_holds_bank :
  assert property (scrub_written |=> bank_held ##1 writeback_valid_q && bank_ram_write_enable);

  scrub_answers_in_write_cycle :
  assert property (scrub_taken |-> ##2 bank_unit_response_valid &&
                   bank_unit_response.op == MAINT_SCRUB);

  read_answers_after_two_cycles :
  assert property (read_taken |-> ##2 bank_unit_response_valid &&
                   bank_unit_response.op == MAINT_READ);

  response_only_when_asked :
  assert property (bank_unit_response_valid |-> $past(read_taken || scrub_taken, 2));

  offline_drops_scrub_and_invalidate :
  assert property (request_taken && (request.op == MAINT_SCRUB ||
                   request.op == MAINT_INVALIDATE) && request_offline |-> !request_access);

  // Check the offline rows and the kept copy
  offline_ready_follows :
  assert property (bank_unit_offline_ready == $past(unit_bank_maint.offline.valid));

  offline_copy_dropped :
  assert property (copy_offline && !unit_bank_lookup_valid_p0 |=> copy_q == '0);

  // Check the error report: from a bank read of a lookup one cycle earlier
  error_from_lookup_read :
  assert property (bank_unit_error.valid |-> $past(
      lookup_read_q
  ) && bank_unit_error.detected != '0 && bank_unit_error.corrected == '0);

  // Cover the arbitration cases
  lookup_lost_seen :
  cover property (unit_bank_lookup_valid_p0 && !lookup_offline && !lookup_read);

  scrub_seen :
  cover property (scrub_written);

  write_data_seen :
  cover property (bank_ram_write_enable && bank_ram_write_data != '0);

endmodule
