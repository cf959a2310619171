// Safety-manager stub

module kh_sm_stub
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    output logic         safe_request_async,
    input  logic         fault_valid,
    output logic         fault_ready,
    input  fault_event_t fault,
    input  logic         fault_pending,
    input  logic         safe_state
);

  timeunit 1ns;
  timeprecision 1ps;

  int unsigned toggles;

  initial begin
    safe_request_async = 1'b0;
    fault_ready = 1'b0;
  end

  // Safe-state pin, toggled away from clock edges
  initial begin
    forever begin
      @(posedge clk);
      if ($urandom_range(999, 0) < safe_pin_permille) begin
        #($urandom_range(900, 100) * 1ps);
        safe_request_async = ~safe_request_async;
        toggles++;
      end
    end
  end

  // The units behind this port are not built: every output stays low
  always @(posedge clk) begin
    fault_ready <= 1'($urandom);
    if (fault_valid !== 1'b0) fail($sformatf("safety manager: ifu_sm_fault_valid is %b, expected 0", fault_valid));
    if (fault_pending !== 1'b0) fail($sformatf("safety manager: ifu_sm_fault_pending is %b, expected 0", fault_pending));
    if (safe_state !== 1'b0) fail($sformatf("safety manager: ifu_sm_safe_state is %b, expected 0", safe_state));
  end

endmodule
