// Testbench settings and shared state

package kh_tb_pkg;
  import kh_pkg::*;

  // Port behaviour knobs
  int unsigned l1i_max_latency = 6;
  int unsigned l1i_ready_percent = 80;
  int unsigned itlb_max_latency = 4;
  int unsigned itlb_ready_percent = 80;
  int unsigned evict_percent = 0;
  int unsigned rename_stall_percent = 0;
  int unsigned rename_burst_percent = 0;
  int unsigned commit_latency = 6;
  int unsigned mispredict_max_delay = 20;
  int unsigned flush_permille = 0;
  int unsigned flush_pair_permille = 0;
  int unsigned target_fault_permille = 0;
  int unsigned apb_permille = 0;
  int unsigned safe_pin_permille = 0;
  int unsigned watchdog_cycles = 20000;
  int unsigned max_errors = 1;

  // Committed path
  logic [PC_WIDTH-1:0] trace[$];

  // Pages the trap handler remaps, by virtual page number
  logic [PPN_WIDTH-1:0] page_repair[logic [VPN_WIDTH-1:0]];

  // Run statistics
  longint unsigned run_cycles;
  longint unsigned committed_uops;
  int unsigned error_count;
  int unsigned op_count[32];
  int unsigned quadrant_count[4];
  int unsigned cfi_count[8];
  int unsigned trap_count[32];
  int unsigned mispredict_count;
  int unsigned flush_count;
  int unsigned mispredict_offset_seen[16];
  int unsigned flush_offset_seen[16];
  int unsigned target_fault_seen[4];
  int unsigned l1i_status_seen[4];
  int unsigned l1i_access_fault_seen;
  int unsigned itlb_page_fault_seen;
  int unsigned itlb_access_fault_seen;
  int unsigned apb_accesses;
  int unsigned evictions;
  int unsigned reset_count;

  // Trap uops seen on the committed path
  typedef struct {
    logic [PC_WIDTH-1:0] pc;
    trap_cause_e         cause;
    logic [PC_WIDTH-1:0] tval;
  } trap_record_t;
  trap_record_t trap_log[$];

  // L1I reads by physical window address
  int unsigned window_reads[logic [PA_WIDTH-1:0]];
  int unsigned window_uncorrectable[logic [PA_WIDTH-1:0]];

  // Report a failure
  function automatic void fail(string message);
    error_count++;
    $error("ERROR: %s", message);
  endfunction

  // Require a condition at the end of a test
  function automatic void require(bit condition, string message);
    if (!condition) fail({"requirement not met: ", message});
  endfunction

  function automatic bit trap_logged(logic [PC_WIDTH-1:0] pc, trap_cause_e cause,
                                     logic [PC_WIDTH-1:0] tval);
    foreach (trap_log[i]) begin
      if (trap_log[i].pc == pc && trap_log[i].cause == cause && trap_log[i].tval == tval) return 1;
    end
    return 0;
  endfunction

  // Read the knobs that a test line can override
  function automatic void read_knob_plusargs();
    void'($value$plusargs("l1i_max_latency=%d", l1i_max_latency));
    void'($value$plusargs("l1i_ready_percent=%d", l1i_ready_percent));
    void'($value$plusargs("itlb_max_latency=%d", itlb_max_latency));
    void'($value$plusargs("itlb_ready_percent=%d", itlb_ready_percent));
    void'($value$plusargs("evict_percent=%d", evict_percent));
    void'($value$plusargs("rename_stall_percent=%d", rename_stall_percent));
    void'($value$plusargs("rename_burst_percent=%d", rename_burst_percent));
    void'($value$plusargs("commit_latency=%d", commit_latency));
    void'($value$plusargs("mispredict_max_delay=%d", mispredict_max_delay));
    void'($value$plusargs("flush_permille=%d", flush_permille));
    void'($value$plusargs("flush_pair_permille=%d", flush_pair_permille));
    void'($value$plusargs("target_fault_permille=%d", target_fault_permille));
    void'($value$plusargs("apb_permille=%d", apb_permille));
    void'($value$plusargs("safe_pin_permille=%d", safe_pin_permille));
    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    if (l1i_max_latency < 1) l1i_max_latency = 1;
    if (itlb_max_latency < 1) itlb_max_latency = 1;
    if (mispredict_max_delay < 1) mispredict_max_delay = 1;
    if (l1i_ready_percent < 1) l1i_ready_percent = 1;
    if (itlb_ready_percent < 1) itlb_ready_percent = 1;
    if (rename_stall_percent > 95) rename_stall_percent = 95;
  endfunction

  function automatic void print_knobs();
    $display("knobs: l1i_lat 1..%0d ready %0d%%, itlb_lat 1..%0d ready %0d%%, rename stall %0d%% burst %0d%%",
             l1i_max_latency, l1i_ready_percent, itlb_max_latency, itlb_ready_percent,
             rename_stall_percent, rename_burst_percent);
    $display("knobs: commit latency %0d, mispredict delay 1..%0d, flush %0d/1000, flush pair %0d/1000, target fault %0d/1000",
             commit_latency, mispredict_max_delay, flush_permille, flush_pair_permille,
             target_fault_permille);
    $display("knobs: evict %0d%%, apb %0d/1000, safe pin %0d/1000, watchdog %0d cycles",
             evict_percent, apb_permille, safe_pin_permille, watchdog_cycles);
  endfunction

endpackage
