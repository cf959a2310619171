// Forced BIST run checker

module kh_bist_slot_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    parameter int unsigned OPERATION_COUNT_WIDTH = 10,
    parameter int unsigned STALL_LIMIT = MAINT_SCRUB_LATENCY_MAX
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                            bist_march_load,
    input logic                            bist_march_active,
    input logic                            bist_march_taken,
    input logic                            bist_march_may_force,
    input logic [SLICE_INTERVAL_WIDTH-1:0] bist_march_slot_left,
    input logic                            march_bist_last,
    input logic                            march_bist_forced,

    // State
    input logic [OPERATION_COUNT_WIDTH-1:0] operations_left_q
);

  typedef logic [SLICE_INTERVAL_WIDTH-1:0] interval_t;

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Follow a run that starts with its slot the operations and the margin ahead, stays forcible,
  // runs without a break and waits STALL_LIMIT cycles at most once forced. Other runs, such as a
  // run cut by a new pass or started late, are not judged here.
  logic            running_q;
  logic            in_rules_q;
  logic      [7:0] stall_count_q;
  logic            in_rules;
  interval_t       slack;

  assign in_rules = in_rules_q && bist_march_may_force && bist_march_active &&
      int'(stall_count_q) <= STALL_LIMIT;
  assign slack = bist_march_slot_left + interval_t'(stall_count_q) - interval_t'(operations_left_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q     <= 1'b0;
      in_rules_q    <= 1'b0;
      stall_count_q <= '0;
    end else if (bist_march_load) begin
      running_q     <= 1'b0;
      in_rules_q    <= bist_march_may_force;
      stall_count_q <= '0;
    end else begin
      if (bist_march_active && !running_q) begin
        running_q <= 1'b1;
        in_rules_q <= in_rules_q && bist_march_may_force && bist_march_slot_left >=
            interval_t'(operations_left_q) + interval_t'(FORCE_MARGIN);
      end else if (running_q && (!bist_march_active || !bist_march_may_force)) begin
        in_rules_q <= 1'b0;
      end
      if (!bist_march_may_force) in_rules_q <= 1'b0;
      if (march_bist_last) running_q <= 1'b0;
      if (bist_march_active && march_bist_forced && !bist_march_taken) begin
        stall_count_q <= stall_count_q + 1'b1;
      end
    end
  end

  // Keep the margin before and after the force, and end inside the slot
  bist_unforced_margin :
  assert property (in_rules && running_q && !march_bist_forced |->
                   bist_march_slot_left >= interval_t'(operations_left_q) +
                   interval_t'(FORCE_MARGIN - 1));

  bist_forced_margin_kept :
  assert property (in_rules && march_bist_forced |->
                   bist_march_slot_left + interval_t'(stall_count_q) >=
                   interval_t'(operations_left_q) && slack >= interval_t'(FORCE_MARGIN - 2));

  bist_forced_within_slot :
  assert property (in_rules && march_bist_last && march_bist_forced |->
                   bist_march_slot_left >= interval_t'(FORCE_MARGIN - 2 - STALL_LIMIT));

  // Cover a forced run that ends inside the rules
  forced_run_end_seen :
  cover property (in_rules && march_bist_last && march_bist_forced);

endmodule
