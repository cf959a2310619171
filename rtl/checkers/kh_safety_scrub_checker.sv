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
    input logic                                   scrub_taken,
    input logic            [MAINT_BANK_WIDTH-1:0] scrub_bank,
    input logic                                   scrub_response_valid,
    input maint_response_t                        scrub_response,
    input logic                                   head_valid,

    // Queue
    input logic [SCRUB_QUEUE_DEPTH-1:0] valid_q,
    input logic [                  1:0] row_push,
    input logic [                  1:0] row_reported,
    input logic [                  1:0] row_pending,
    input logic [                  1:0] row_offline
);

  localparam int unsigned BANKS = TWO_SETS ? 4 : 2;
  localparam int unsigned PORT_BANKS = 1 << MAINT_BANK_WIDTH;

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

  // Scrubs taken and not yet answered, by bank and by cycles since the take. Track them apart from
  // the queue's in-progress flops, because the queue forgets a scrub whose row goes offline while
  // the array may still answer it within MAINT_SCRUB_LATENCY_MAX cycles.
  logic [PORT_BANKS-1:0][MAINT_SCRUB_LATENCY_MAX-1:0] waiting_q;
  logic [PORT_BANKS-1:0][MAINT_SCRUB_LATENCY_MAX-1:0] waiting_left;

  // Drop the oldest waiting scrub of the answered bank
  always_comb begin
    waiting_left = waiting_q;
    if (scrub_response_valid) begin
      for (int age = MAINT_SCRUB_LATENCY_MAX - 1; age >= 0; age--) begin
        if (waiting_q[scrub_response.bank][age]) begin
          waiting_left[scrub_response.bank][age] = 1'b0;
          break;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned b = 0; b < PORT_BANKS; b++) begin
        waiting_q[b] <= {
          waiting_left[b][MAINT_SCRUB_LATENCY_MAX-2:0],
          scrub_taken && scrub_bank == MAINT_BANK_WIDTH'(b)
        };
      end
    end
  end

  // Every scrub response answers a scrub of its bank taken at most MAINT_SCRUB_LATENCY_MAX cycles
  // before
  response_in_progress :
  assert property (scrub_response_valid |-> waiting_q[scrub_response.bank] != '0);

  // Cover dedup, two rows a cycle, the hold level and dropped rows
  pending_row_seen :
  cover property (row_reported[0] && row_pending[0]);

  two_pushes_seen :
  cover property (row_push == 2'b11);

  hold_level_seen :
  cover property (valid_q[SCRUB_HOLD_LEVEL-1]);

  offline_report_seen :
  cover property (row_reported[0] && row_offline[0]);

  logic unused_banks;
  assign unused_banks = ^{BANKS, scrub_response.op, scrub_response.row, scrub_response.mismatch,
                         scrub_response.mismatch_groups, scrub_response.mismatch_bit};

endmodule
