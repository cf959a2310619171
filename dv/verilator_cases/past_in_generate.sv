// Sampled value of a generate-local signal

// Each loop iteration asserts that its response follows its own request by two cycles. Only
// iteration 1 requests, so every assertion holds. Verilator 5.052 fails the assertion of iteration
// 1 because $past of the local take reads take of iteration 0.
module past_in_generate;
  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned PORTS = 2;
  localparam int unsigned REQUEST_CYCLE = 12;
  localparam int unsigned LAST_CYCLE = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  logic [PORTS-1:0] request = '0;
  logic [PORTS-1:0] response_first;
  logic [PORTS-1:0] response_second;

  always #5 clk = ~clk;

  // Stimulus: one request on port 1
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 2) rst_n <= 1'b1;
    request <= {cycle == REQUEST_CYCLE, 1'b0};
    if (cycle == LAST_CYCLE) begin
      $display("TEST PASSED");
      $finish;
    end
  end

  // Two-cycle response
  always_ff @(posedge clk) begin
    response_first  <= request;
    response_second <= response_first;
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic take;
    assign take = request[port];

    a_response_from_request :
    assert property (@(posedge clk) disable iff (!rst_n) response_second[port] |-> $past(take, 2))
    else $error("port %0d: response at cycle %0d without a request two cycles before", port, cycle);
  end

endmodule
