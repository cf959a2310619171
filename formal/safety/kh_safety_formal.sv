// Safety controller progress proof

module kh_safety_formal
  import kh_pkg::*;
  import kh_safety_pkg::*;
#(
    // Cycles from a safe-state cause to the restart of fetch
    parameter int unsigned ENTRY_BUDGET = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                        apb_ifu_psel,
    input logic                        apb_ifu_penable,
    input logic                        apb_ifu_pwrite,
    input logic [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input logic [  APB_DATA_WIDTH-1:0] apb_ifu_pwdata,
    input logic [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input logic [                 2:0] apb_ifu_pprot,

    input logic                               sm_ifu_safe_request_async,
    input logic                               sm_ifu_fault_ready,
    input array_report_t [ARRAYS-1:0]         array_safety_report,
    input resume_point_t                      deliver_safety_resume,
    input logic          [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic          [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count
);

  logic         [APB_DATA_WIDTH-1:0] ifu_apb_prdata;
  logic                              ifu_apb_pready;
  logic                              ifu_apb_pslverr;
  logic                              ifu_sm_fault_valid;
  fault_event_t                      ifu_sm_fault;
  logic                              ifu_sm_fault_pending;
  logic                              ifu_sm_safe_state;
  array_maint_t [        ARRAYS-1:0] safety_array_maint;
  retire_mask_t                      safety_retired_ways;
  logic                              safety_bpu_enable;
  logic                              safety_bpu_hold_p0;
  logic                              safety_ucache_enable;
  logic                              safety_ucache_flush_valid;
  logic                              safety_safe_state;
  logic                              safety_ftq_restart_valid;

  kh_safety u_safety (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_ifu_psel             (apb_ifu_psel),
      .apb_ifu_penable          (apb_ifu_penable),
      .apb_ifu_pwrite           (apb_ifu_pwrite),
      .apb_ifu_paddr            (apb_ifu_paddr),
      .apb_ifu_pwdata           (apb_ifu_pwdata),
      .apb_ifu_pstrb            (apb_ifu_pstrb),
      .apb_ifu_pprot            (apb_ifu_pprot),
      .ifu_apb_prdata           (ifu_apb_prdata),
      .ifu_apb_pready           (ifu_apb_pready),
      .ifu_apb_pslverr          (ifu_apb_pslverr),
      .sm_ifu_safe_request_async(sm_ifu_safe_request_async),
      .ifu_sm_fault_valid       (ifu_sm_fault_valid),
      .sm_ifu_fault_ready       (sm_ifu_fault_ready),
      .ifu_sm_fault             (ifu_sm_fault),
      .ifu_sm_fault_pending     (ifu_sm_fault_pending),
      .ifu_sm_safe_state        (ifu_sm_safe_state),
      .safety_array_maint       (safety_array_maint),
      .array_safety_report      (array_safety_report),
      .safety_retired_ways      (safety_retired_ways),
      .safety_bpu_enable        (safety_bpu_enable),
      .safety_bpu_hold_p0       (safety_bpu_hold_p0),
      .safety_ucache_enable     (safety_ucache_enable),
      .safety_ucache_flush_valid(safety_ucache_flush_valid),
      .safety_safe_state        (safety_safe_state),
      .safety_ftq_restart_valid (safety_ftq_restart_valid),
      .deliver_safety_resume    (deliver_safety_resume),
      .deliver_regs_decode_count(deliver_regs_decode_count),
      .deliver_regs_cache_count (deliver_regs_cache_count)
  );

  // Start in reset, then stay out of it
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (!rst_n);
    else assume (rst_n);
  end

  // Delivery is never halted behind a trap uop here
  always_comb assume (!deliver_safety_resume.halted);

  // Time each safe-state entry from its cause to the restart
  logic       cause;
  logic       waiting_q;
  logic [6:0] waited_q;

  assign cause = u_safety.cause_any && !safety_safe_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (cause) begin
      waiting_q <= 1'b1;
      waited_q  <= 7'd1;
    end else if (safety_ftq_restart_valid) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (waiting_q && waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  // Present a queued event whenever the output is free, and hold it until it is taken
  logic         output_free_q;
  logic         event_queued_q;
  logic         fault_waiting_q;
  fault_event_t fault_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_free_q   <= 1'b0;
      event_queued_q  <= 1'b0;
      fault_waiting_q <= 1'b0;
      fault_shown_q   <= '0;
    end else begin
      output_free_q   <= !ifu_sm_fault_valid || sm_ifu_fault_ready;
      event_queued_q  <= |u_safety.event_q;
      fault_waiting_q <= ifu_sm_fault_valid && !sm_ifu_fault_ready;
      fault_shown_q   <= ifu_sm_fault;
    end
  end

  // Take a slice offline only in the cycle after it was shown with its rows clear of scrubs, and
  // keep it while offline
  logic           [ARRAYS-1:0] offline_valid_q;
  maint_offline_t [ARRAYS-1:0] offline_q;
  logic                        slice_valid_q;
  array_id_e                   slice_array_q;
  maint_offline_t              slice_q;
  logic                        slice_clear_q;
  logic                        offline_starts_clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offline_valid_q <= '0;
      offline_q       <= '0;
      slice_valid_q   <= 1'b0;
      slice_array_q   <= array_id_e'(0);
      slice_q         <= '0;
      slice_clear_q   <= 1'b0;
    end else begin
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        offline_valid_q[a] <= safety_array_maint[a].offline.valid;
        offline_q[a]       <= safety_array_maint[a].offline;
      end
      slice_valid_q <= u_safety.bist_slice_valid;
      slice_array_q <= u_safety.bist_slice_array;
      slice_q       <= u_safety.bist_slice;
      slice_clear_q <= u_safety.bist_slice_clear;
    end
  end

  always_comb begin
    offline_starts_clean = 1'b1;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (safety_array_maint[a].offline.valid && !offline_valid_q[a] &&
          !(slice_valid_q && slice_array_q == array_id_e'(a) && slice_clear_q &&
            slice_q.bank == safety_array_maint[a].offline.bank &&
            slice_q.slice == safety_array_maint[a].offline.slice)) begin
        offline_starts_clean = 1'b0;
      end
      if (safety_array_maint[a].offline.valid && offline_valid_q[a] &&
          (safety_array_maint[a].offline.bank != offline_q[a].bank ||
           safety_array_maint[a].offline.slice != offline_q[a].slice)) begin
        offline_starts_clean = 1'b0;
      end
    end
  end

  // Check the restart budget, the event handshake and the slice start
  always_comb begin
    if (rst_n && !initial_cycle) begin
      safe_restart_seen : cover (waiting_q && safety_ftq_restart_valid);
      fault_event_seen : cover (event_queued_q && output_free_q && ifu_sm_fault_valid);
      bist_slice_start_clean : assert (offline_starts_clean);
      safe_restart_within_budget :
      assert (!waiting_q || safety_ftq_restart_valid || int'(waited_q) < ENTRY_BUDGET);
      safe_restart_next_cycle : assert (!waiting_q || safety_ftq_restart_valid);
      fault_event_presented : assert (!(event_queued_q && output_free_q) || ifu_sm_fault_valid);
      fault_event_held :
      assert (!fault_waiting_q || (ifu_sm_fault_valid && ifu_sm_fault == fault_shown_q));
    end
  end

endmodule
