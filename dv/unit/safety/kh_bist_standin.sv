// Stand-in for kh_bist in the safety unit testbench
//
// The ports are those of the contract. Every output comes from a variable that the testbench
// writes through the hierarchy, so the testbench plays the BIST scheduler. The testbench writes the
// init flag of the next cycle, because the contract shows that value a cycle ahead.

/* verilator lint_off DECLFILENAME */
module kh_bist
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                            safety_bist_enable,
    input logic                            safety_bist_safe_state,
    input logic                            safety_bist_new_pass,
    input logic [SLICE_INTERVAL_WIDTH-1:0] safety_bist_interval,
    input retire_mask_t                    safety_bist_retired_ways,
    input logic                            safety_bist_retire_refused,

    output array_maint_t  [ARRAYS-1:0] bist_safety_maint,
    input  array_report_t [ARRAYS-1:0] safety_bist_report,

    output logic           bist_safety_slice_valid,
    output array_id_e      bist_safety_slice_array,
    output maint_offline_t bist_safety_slice,
    input  logic           safety_bist_slice_clear,

    output logic         bist_safety_hold_p0,
    output logic         bist_safety_init_done,
    output logic         bist_safety_init_done_next,
    output logic         bist_safety_running,
    output logic         bist_safety_transient_valid,
    output array_id_e    bist_safety_transient_array,
    output logic         bist_safety_fault_valid,
    output bist_fault_t  bist_safety_fault,
    output logic         bist_safety_fault_retire,
    output retire_mask_t bist_safety_fault_way,
    output logic         bist_safety_late_valid,
    output logic         bist_safety_pass_start,
    output logic         bist_safety_pass_end,
    output logic [SLICE_INDEX_WIDTH-1:0] bist_safety_slice_index,
    output logic         bist_safety_rerun
);

  // Outputs as the testbench sets them
  typedef struct packed {
    logic                         slice_valid;
    array_id_e                    slice_array;
    maint_offline_t               slice;
    logic                         hold_p0;
    logic                         init_done;
    logic                         running;
    logic                         transient_valid;
    array_id_e                    transient_array;
    logic                         fault_valid;
    bist_fault_t                  fault;
    logic                         fault_retire;
    retire_mask_t                 fault_way;
    logic                         late_valid;
    logic                         pass_start;
    logic                         pass_end;
    logic [SLICE_INDEX_WIDTH-1:0] slice_index;
    logic                         rerun;
  } bist_drive_t;

  array_maint_t [ARRAYS-1:0] drive_maint;
  bist_drive_t               drive;

  initial begin
    drive_maint = '0;
    drive       = '0;
  end

  assign bist_safety_maint           = drive_maint;
  assign bist_safety_slice_valid     = drive.slice_valid;
  assign bist_safety_slice_array     = drive.slice_array;
  assign bist_safety_slice           = drive.slice;
  assign bist_safety_hold_p0         = drive.hold_p0;
  assign bist_safety_init_done_next  = drive.init_done;
  assign bist_safety_running         = drive.running;
  assign bist_safety_transient_valid = drive.transient_valid;
  assign bist_safety_transient_array = drive.transient_array;
  assign bist_safety_fault_valid     = drive.fault_valid;
  assign bist_safety_fault           = drive.fault;
  assign bist_safety_fault_retire    = drive.fault_retire;
  assign bist_safety_fault_way       = drive.fault_way;
  assign bist_safety_late_valid      = drive.late_valid;
  assign bist_safety_pass_start      = drive.pass_start;
  assign bist_safety_pass_end        = drive.pass_end;
  assign bist_safety_slice_index     = drive.slice_index;
  assign bist_safety_rerun           = drive.rerun;

  // Show the init flag a cycle after the testbench wrote it
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= drive.init_done;
    end
  end

  assign bist_safety_init_done = init_done_q;

  logic unused_inputs;
  assign unused_inputs = ^{safety_bist_enable, safety_bist_safe_state,
                           safety_bist_new_pass, safety_bist_interval, safety_bist_retired_ways,
                           safety_bist_report, safety_bist_slice_clear,
                           safety_bist_retire_refused};

endmodule
/* verilator lint_on DECLFILENAME */
