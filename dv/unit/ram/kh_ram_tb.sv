// RAM wrapper unit testbench

module tb;

  localparam int unsigned SHAPES = 7;

  logic                     clk = 1'b0;
  logic        [SHAPES-1:0] done;
  int unsigned              failures   [SHAPES];
  int unsigned              total;

  always #5 clk = !clk;

  kh_ram_check #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_flops_small (
      .clk(clk),
      .done(done[0]),
      .failures(failures[0])
  );
  kh_ram_check #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_flops_limit (
      .clk(clk),
      .done(done[1]),
      .failures(failures[1])
  );
  kh_ram_check #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_one_macro (
      .clk(clk),
      .done(done[2]),
      .failures(failures[2])
  );
  kh_ram_check #(
      .DEPTH(1024),
      .WIDTH(64)
  ) u_deep (
      .clk(clk),
      .done(done[3]),
      .failures(failures[3])
  );
  kh_ram_check #(
      .DEPTH(64),
      .WIDTH(600)
  ) u_wide (
      .clk(clk),
      .done(done[4]),
      .failures(failures[4])
  );
  kh_ram_check #(
      .DEPTH(100),
      .WIDTH(50)
  ) u_odd (
      .clk(clk),
      .done(done[5]),
      .failures(failures[5])
  );
  kh_ram_check #(
      .DEPTH(2048),
      .WIDTH(36)
  ) u_tiled (
      .clk(clk),
      .done(done[6]),
      .failures(failures[6])
  );

  // Wait for every shape, with a cycle watchdog
  initial begin
    int unsigned cycles;
    cycles = 0;
    while (done !== '1 && cycles < 200000) begin
      @(posedge clk);
      cycles++;
    end
    total = 0;
    foreach (failures[index]) total += failures[index];
    if (done !== '1) begin
      $error("watchdog: shapes %b not done after %0d cycles", done, cycles);
      total++;
    end
    $display("%0d cycles, %0d failures", cycles, total);
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
