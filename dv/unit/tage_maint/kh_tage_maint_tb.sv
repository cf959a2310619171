// Maintenance port unit testbench

module tb;

  localparam int unsigned CHECKS = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;

  logic                     clk = 1'b0;
  logic        [CHECKS-1:0] done;
  int unsigned              failures   [CHECKS];
  int unsigned              total;

  always #5 clk = !clk;

  // Tagged-table, indirect-target-cache and small-bank shapes
  kh_maint_array_check #(
      .NAME     ("tagged"),
      .BANK_ROWS(256),
      .WIDTH    (32),
      .UNITS    (2),
      .CYCLES   (30000)
  ) u_tagged (
      .clk     (clk),
      .done    (done[0]),
      .failures(failures[0])
  );

  kh_maint_array_check #(
      .NAME     ("itc"),
      .BANK_ROWS(128),
      .WIDTH    (49),
      .UNITS    (1),
      .CYCLES   (30000)
  ) u_itc (
      .clk     (clk),
      .done    (done[1]),
      .failures(failures[1])
  );

  kh_maint_array_check #(
      .NAME     ("small"),
      .BANK_ROWS(32),
      .WIDTH    (6),
      .UNITS    (2),
      .CYCLES   (30000)
  ) u_small (
      .clk     (clk),
      .done    (done[2]),
      .failures(failures[2])
  );

  // Wiring of the two units
  kh_tage_itc_check u_units (
      .clk     (clk),
      .done    (done[3]),
      .failures(failures[3])
  );

  // Stop on the cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles without the end of every check", WATCHDOG_CYCLES);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    total = 0;
    foreach (failures[check]) total += failures[check];
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
