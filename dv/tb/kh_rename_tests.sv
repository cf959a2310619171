// Rename backpressure over a kernel

module kh_rename_tests
  import kh_pkg::*;
  import kh_tb_pkg::*;
  import kh_prog_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned LONGEST = 24;
  localparam int unsigned AIM_FILL = RENAME_WIDTH + 1;
  localparam int unsigned AIM_EMPTY = RENAME_WIDTH + 2;
  localparam int unsigned AIM_HOLD = RENAME_WIDTH + 3;
  localparam int unsigned AIMS = AIM_HOLD + RENAME_WIDTH;
  localparam int unsigned PATTERN_STALLS = 40;
  localparam int unsigned PATTERNS = 6;
  localparam int unsigned PATTERN_LOW[PATTERNS] = '{1, 1, 2, 3, 1, 6};
  localparam int unsigned PATTERN_HIGH[PATTERNS] = '{1, 2, 1, 3, 5, 1};
  localparam int unsigned DUTIES = 5;
  localparam int unsigned DUTY_PERCENT[DUTIES] = '{10, 30, 50, 70, 90};
  localparam int unsigned DUTY_SLACK = 5;
  localparam int unsigned PHASES = DUTIES + 2;
  localparam int unsigned PHASE_SHARES[PHASES] = '{3, 1, 1, 1, 1, 1, 1};
  localparam int unsigned SHARES = 9;
  localparam int unsigned AIM_PATIENCE = 50;
  localparam int unsigned PHASE_LEAST_CYCLES = 500;
  localparam int unsigned AIMED_LEAST = 4;

  string active_test;
  int phase;
  bit aimed;
  bit periodic;
  int unsigned duty;
  longint unsigned phase_first_cycle;
  longint unsigned phase_first_low;

  function automatic bit is_test(string name);
    /*verilator no_inline_task*/
    return name == "rename_duty";
  endfunction

  // Quick memories and no other traffic, so that the queue fills behind a stalled rename
  function automatic bit set_knobs(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    active_test = name;
    l1i_max_latency = 3;
    l1i_ready_percent = 90;
    itlb_max_latency = 2;
    itlb_ready_percent = 90;
    rename_stall_percent = 0;
    rename_burst_percent = 0;
    commit_latency = 6;
    mispredict_max_delay = 8;
    flip_ready_inputs = 1;
    return 1;
  endfunction

  function automatic bit build(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return 0;
    tb.kernel_program();
    return 1;
  endfunction

  function automatic int unsigned lanes_of(logic [RENAME_WIDTH-1:0] valid);
    /*verilator no_inline_task*/
    int unsigned count = 0;
    foreach (valid[lane]) count += valid[lane];
    return count;
  endfunction

  // Port figures, taken at each clock edge for the cycle that ends there
  int unsigned low_lanes[];
  int unsigned stall_lengths[];
  int unsigned start_lanes[];
  int unsigned release_lanes[];
  int unsigned after_full_release[];
  int unsigned aimed_starts[];
  int unsigned held_releases[];
  int unsigned grew_behind;
  int unsigned redirects_held;
  int unsigned low_cycles;
  longint unsigned phase_cycles[PHASES];
  longint unsigned phase_low[PHASES];
  bit in_stall;
  int unsigned stall_length;
  int unsigned last_lanes;
  bit last_low;
  bit last_redirect;
  bit full_release;

  initial begin
    low_lanes = new[RENAME_WIDTH + 1];
    stall_lengths = new[LONGEST + 2];
    start_lanes = new[RENAME_WIDTH + 1];
    release_lanes = new[RENAME_WIDTH + 1];
    after_full_release = new[RENAME_WIDTH + 1];
    aimed_starts = new[AIMS];
    held_releases = new[RENAME_WIDTH + 1];
  end

  always @(posedge clk) begin
    if (!rst_n || active_test == "") begin
      in_stall = 0;
      last_low = 0;
      full_release = 0;
    end else begin
      int unsigned lanes;
      bit low;
      lanes = lanes_of(tb.ifu_rename_valid);
      low = tb.rename_ifu_ready !== 1'b1;

      // A release that took six lanes shows what the queue held behind them
      if (full_release) after_full_release[lanes]++;
      full_release = 0;

      if (low) begin
        low_cycles++;
        low_lanes[lanes]++;
        if (!in_stall) begin
          in_stall = 1;
          stall_length = 0;
          start_lanes[lanes]++;
        end
        stall_length++;
        if (last_low && !last_redirect && lanes > last_lanes) grew_behind++;
        if (tb.be_ifu_redirect_valid && lanes > 0) redirects_held++;
      end else if (in_stall) begin
        in_stall = 0;
        stall_lengths[stall_length > LONGEST ? LONGEST + 1 : stall_length]++;
        release_lanes[lanes]++;
        full_release = lanes == RENAME_WIDTH && !tb.be_ifu_redirect_valid;
      end
      last_lanes = lanes;
      last_low = low;
      last_redirect = tb.be_ifu_redirect_valid;
    end
  end

  // Stalls asked for in the middle of a cycle, from the lanes of that cycle
  int unsigned aim;
  int unsigned aim_wait;
  int unsigned lanes_before;
  int unsigned high_run;
  int unsigned pattern;
  int unsigned pattern_runs[PATTERNS];
  bit holding;
  int unsigned hold_target;
  int unsigned hold_cycles;

  function automatic int unsigned draw_length();
    /*verilator no_inline_task*/
    return chance(50) ? pick(1, 4) : pick(1, LONGEST);
  endfunction

  always @(negedge clk) begin
    if (rst_n && active_test != "") begin
      int unsigned lanes_now;
      bit idle;
      lanes_now = lanes_of(tb.ifu_rename_valid);
      idle = tb.rename_ifu_ready === 1'b1 && rename_stall_asked == 0 && tb.backend.stall_left == 0;
      high_run = idle ? high_run + 1 : 0;

      // Held until the lanes reach a count, then released in the next cycle
      if (holding) begin
        if (lanes_now >= hold_target || hold_cycles >= LONGEST || tb.be_ifu_redirect_valid === 1'b1) begin
          holding = 0;
          if (lanes_now >= hold_target) held_releases[hold_target]++;
        end else begin
          rename_stall_asked = 1;
          hold_cycles++;
        end
      end

      // Aimed at a lane count, at the cycle the lanes fill and at the cycle they empty
      if (aimed && idle) begin
        bit match;
        if (aim >= AIM_HOLD) match = lanes_now < aim - AIM_HOLD + 1;
        else if (aim == AIM_FILL) match = lanes_now == RENAME_WIDTH && lanes_before < RENAME_WIDTH;
        else if (aim == AIM_EMPTY) match = lanes_now == 0 && lanes_before > 0;
        else match = lanes_now == aim;
        aim_wait++;
        if (!match && aim_wait > AIM_PATIENCE) begin
          aim = pick(0, AIMS - 1);
          aim_wait = 0;
        end
        if (match) begin
          aim_wait = 0;
          if (aim >= AIM_HOLD) begin
            holding = 1;
            hold_target = aim - AIM_HOLD + 1;
            hold_cycles = 1;
            rename_stall_asked = 1;
          end else begin
            rename_stall_asked = draw_length();
          end
          aimed_starts[aim]++;
          aim = pick(0, AIMS - 1);
        end
      end

      // Random stall lengths, started while the phase is short of its share of cycles not ready.
      // Above half the cycles, stalls are longer and start at once, or one ready cycle between two
      // stalls would hold the share below the mark.
      if (duty > 0 && idle && 100 * (low_cycles - phase_first_low) < duty * (run_cycles - phase_first_cycle)) begin
        if (duty <= 50) begin
          if (chance(50)) rename_stall_asked = draw_length();
        end else begin
          rename_stall_asked = pick(1, 2 * LONGEST);
        end
      end

      // Fixed low and high runs
      if (periodic && idle && high_run >= PATTERN_HIGH[pattern]) begin
        rename_stall_asked = PATTERN_LOW[pattern];
        pattern_runs[pattern]++;
        if (pattern_runs[pattern] % PATTERN_STALLS == 0) pattern = (pattern + 1) % PATTERNS;
      end
      lanes_before = lanes_now;
    end
  end

  // The aimed phase runs on, up to half the trace, until every aim has had a few stalls. An aim
  // that finds no match within AIM_PATIENCE cycles gives way to another.
  function automatic bit aims_covered();
    /*verilator no_inline_task*/
    for (int i = AIM_FILL; i < AIMS; i++) if (aimed_starts[i] < AIMED_LEAST) return 0;
    for (int lanes = 0; lanes <= RENAME_WIDTH; lanes++) if (start_lanes[lanes] < AIMED_LEAST) return 0;
    for (int lanes = 1; lanes <= RENAME_WIDTH; lanes++)
      if (held_releases[lanes] < AIMED_LEAST || low_lanes[lanes] < AIMED_LEAST) return 0;
    return 1;
  endfunction

  // Phases by trace position: aimed stalls, fixed patterns, then random stalls at each duty
  task automatic run_events(string name);
    /*verilator no_inline_task*/
    int unsigned shares = 0;
    int unsigned first_position = 0;
    if (!is_test(name)) return;
    aim = pick(0, AIMS - 1);
    for (phase = 0; phase < PHASES && rst_n && !tb.backend.done && error_count == 0; phase++) begin
      int unsigned last_position;
      phase_first_cycle = run_cycles;
      phase_first_low = low_cycles;

      // The later phases share what the aimed phase left of the trace
      if (phase == 1) begin
        first_position = tb.backend.committed_position;
        shares = 0;
      end
      shares += PHASE_SHARES[phase];
      last_position = phase == 0 ? trace.size() * shares / SHARES
                                 : first_position + (trace.size() - first_position) * shares / (PHASES - 1);
      aimed = phase == 0;
      periodic = phase == 1;
      duty = phase > 1 ? DUTY_PERCENT[phase - 2] : 0;
      if (phase > 1)
        $display("progress: rename phase %0d from cycle %0d: random stalls for %0d %% not ready", phase, run_cycles, duty);
      else
        $display("progress: rename phase %0d from cycle %0d: %s", phase, run_cycles,
                 phase == 0 ? "stalls aimed at lane counts" : "fixed patterns");
      while ((tb.backend.committed_position < last_position
              || (phase == 0 && !aims_covered() && tb.backend.committed_position < trace.size() / 2))
             && !tb.backend.done && error_count == 0)
        @(posedge clk);
      phase_cycles[phase] = run_cycles - phase_first_cycle;
      phase_low[phase] = low_cycles - phase_first_low;
    end
    aimed = 0;
    periodic = 0;
    duty = 0;
  endtask

  function automatic string histogram(int unsigned counts[], int first);
    /*verilator no_inline_task*/
    string text = "";
    for (int i = first; i < counts.size(); i++) text = {text, $sformatf(" %0d", counts[i])};
    return text;
  endfunction

  function automatic void final_checks(string name);
    /*verilator no_inline_task*/
    if (!is_test(name)) return;
    for (int lanes = 1; lanes <= RENAME_WIDTH; lanes++)
      require(low_lanes[lanes] > 0, $sformatf("rename not ready with exactly %0d lanes valid", lanes));
    for (int length = 1; length <= LONGEST; length++)
      require(stall_lengths[length] > 0, $sformatf("a rename stall of exactly %0d cycles", length));
    for (int lanes = 0; lanes <= RENAME_WIDTH; lanes++)
      require(start_lanes[lanes] > 0, $sformatf("a stall started with %0d lanes valid", lanes));
    require(aimed_starts[AIM_FILL] > 0, "a stall started in the cycle the sixth lane became valid");
    require(aimed_starts[AIM_EMPTY] > 0, "a stall started in the cycle the lanes emptied");
    for (int lanes = 1; lanes <= RENAME_WIDTH; lanes++)
      require(held_releases[lanes] > 0, $sformatf("a stall released in the cycle after %0d or more lanes became valid", lanes));
    foreach (pattern_runs[i])
      require(pattern_runs[i] > 0, $sformatf("pattern of %0d cycles low and %0d high", PATTERN_LOW[i], PATTERN_HIGH[i]));
    require(grew_behind > 0, "lanes added behind the last valid one while rename was not ready");
    require(redirects_held > 0, "a back-end redirect while rename held valid lanes");
    require(tb.monitor.rename_hold_checks > 0, "lanes checked while rename was not ready");
    for (int i = 0; i < PHASES; i++)
      require(phase_cycles[i] >= PHASE_LEAST_CYCLES, $sformatf("phase %0d ran %0d cycles or more", i, PHASE_LEAST_CYCLES));
    for (int i = 0; i < DUTIES; i++) begin
      real share = phase_cycles[i+2] > 0 ? 100.0 * real'(phase_low[i+2]) / real'(phase_cycles[i+2]) : 0.0;
      require(share >= DUTY_PERCENT[i] - DUTY_SLACK && share <= DUTY_PERCENT[i] + DUTY_SLACK,
              $sformatf("phase %0d not ready in %0d %% of cycles, give or take %0d, measured %.1f %%", i + 2,
                        DUTY_PERCENT[i], DUTY_SLACK, share));
    end
`ifndef VERILATOR
    require(tb.interface_tests.flip_cycles > 0, "ready inputs inverted inside a cycle");
`endif
  endfunction

  function automatic void report();
    /*verilator no_inline_task*/
    if (active_test == "") return;
    for (int i = 0; i < PHASES; i++)
      $display("rename: phase %0d, %0d cycles, rename not ready in %.1f %%", i, phase_cycles[i],
               phase_cycles[i] > 0 ? 100.0 * real'(phase_low[i]) / real'(phase_cycles[i]) : 0.0);
    $display("rename: not-ready cycles by valid lanes 0 to %0d:%s", RENAME_WIDTH, histogram(low_lanes, 0));
    $display("rename: stalls by length 1 to %0d and longer:%s", LONGEST, histogram(stall_lengths, 1));
    $display("rename: stalls by lanes at the start:%s, at the release:%s", histogram(start_lanes, 0),
             histogram(release_lanes, 0));
    $display("rename: aimed starts at 0 to %0d lanes, at the fill and at the empty cycle, and holds until 1 to %0d lanes:%s",
             RENAME_WIDTH, RENAME_WIDTH, histogram(aimed_starts, 0));
    $display("rename: holds released once 1 to %0d or more lanes were valid:%s", RENAME_WIDTH, histogram(held_releases, 1));
    $display("rename: lanes after a release that took six:%s", histogram(after_full_release, 0));
    $display("rename: %0d cycles with lanes added behind, %0d redirects over held lanes, %0d held-lane checks, %0d cycles with inputs inverted",
             grew_behind, redirects_held, tb.monitor.rename_hold_checks, tb.interface_tests.flip_cycles);
  endfunction

endmodule
