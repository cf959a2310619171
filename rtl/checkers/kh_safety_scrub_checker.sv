// Scrub queue checker

module kh_safety_scrub_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter bit TWO_SETS = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic scrub_taken,
    input logic scrub_response_valid,
    input logic head_valid,

    // Queue
    input logic [SCRUB_QUEUE_DEPTH-1:0] valid_q,
    input logic [                  1:0] row_push,
    input logic [                  1:0] row_reported,
    input logic [                  1:0] row_pending,
    input logic [                  1:0] row_offline,
    input logic                         progress_any
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned kept;

  // Valid entries, less a head taken in this cycle
  always_comb begin
    kept = 0;
    for (int unsigned i = 0; i < SCRUB_QUEUE_DEPTH; i++) kept += valid_q[i];
    if (scrub_taken) kept -= 1;
  end

  // The valid entries form a prefix of the queue
  valid_prefix :
  assert property ((valid_q & (valid_q + 1'b1)) == '0);

  // A push never meets a full queue: the hold level and the depth cover the lookups in flight
  no_push_into_full :
  assert property (kept + int'(row_push[0]) + int'(row_push[1]) <= SCRUB_QUEUE_DEPTH);

  // Only the BTB reports a second row
  second_row_btb :
  assert property (TWO_SETS || !row_reported[1]);

  taken_when_offered :
  assert property (scrub_taken |-> head_valid);

  // Every scrub response belongs to a scrub in progress
  response_in_progress :
  assert property (scrub_response_valid |-> $past(progress_any) || progress_any);

  // Cover dedup, two rows a cycle, the hold level and dropped rows
  pending_row_seen :
  cover property (row_reported[0] && row_pending[0]);

  two_pushes_seen :
  cover property (row_push == 2'b11);

  hold_level_seen :
  cover property (valid_q[SCRUB_HOLD_LEVEL-1]);

  offline_report_seen :
  cover property (row_reported[0] && row_offline[0]);

endmodule
