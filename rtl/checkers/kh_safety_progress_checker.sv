// Safe-state and event progress checker

module kh_safety_progress_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter int unsigned ENTRY_BUDGET = 64
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input resume_point_t deliver_safety_resume,
    input logic          safety_safe_state,
    input logic          safety_ftq_restart_valid,
    input logic          ifu_sm_fault_valid,
    input logic          sm_ifu_fault_ready,
    input fault_event_t  ifu_sm_fault,

    // State
    input logic        cause_any,
    input fault_bits_t event_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic cause;

  assign cause = cause_any && !safety_safe_state && !deliver_safety_resume.halted;

  // Restart fetch within the entry budget, in fact in the next cycle
  safe_restart_within_budget :
  assert property (cause |-> ##[1:ENTRY_BUDGET] safety_ftq_restart_valid);

  safe_restart_next_cycle :
  assert property (cause |=> safety_ftq_restart_valid);

  // Present a queued event whenever the output is free, and hold it until it is taken
  fault_event_presented :
  assert property ((|event_q) && (!ifu_sm_fault_valid || sm_ifu_fault_ready) |=>
                   ifu_sm_fault_valid);

  fault_event_held :
  assert property (ifu_sm_fault_valid && !sm_ifu_fault_ready |=>
                   ifu_sm_fault_valid && $stable(ifu_sm_fault));

  // Cover an entry and an event that waits for the manager
  entry_seen :
  cover property (cause);

  event_waits_seen :
  cover property (ifu_sm_fault_valid && !sm_ifu_fault_ready && (|event_q));

endmodule
