// Testbench settings and shared state

package kh_tb_pkg;
  import kh_pkg::*;

  // Port behaviour knobs
  int unsigned l1i_min_latency = 1;
  int unsigned l1i_max_latency = 6;
  int unsigned l1i_ready_percent = 80;
  int unsigned itlb_min_latency = 1;
  int unsigned itlb_max_latency = 4;
  int unsigned itlb_ready_percent = 80;
  int unsigned evict_percent = 0;
  int unsigned rename_stall_percent = 0;
  int unsigned rename_burst_percent = 0;
  int unsigned commit_latency = 6;
  int unsigned mispredict_max_delay = 20;
  int unsigned flush_permille = 0;
  int unsigned flush_pair_permille = 0;
  int unsigned flush_triple_permille = 0;
  int unsigned target_fault_permille = 0;
  int unsigned apb_permille = 0;
  int unsigned safe_pin_permille = 0;
  int unsigned watchdog_cycles = 20000;
  int unsigned trap_cache_flush = 1;
  int unsigned max_errors = 1;

  // Micro-op cache traffic knobs
  int unsigned code_evict_permille = 0;
  int unsigned patch_percent = 0;
  int unsigned fill_flush_permille = 0;
  int unsigned switch_flush_percent = 0;

  // Background APB writes to CONTROL and SAFE_CONTROL become reads of the same register
  bit apb_spare_controls = 0;

  // Ready inputs inverted for a moment inside every cycle, as in ports_independent
  bit flip_ready_inputs = 0;

  // Rename stall that a test asks for, in cycles from the next one. The back-end model takes it at
  // the next clock edge, or after the last level of a planned rename ready sequence.
  int unsigned rename_stall_asked = 0;

  // Committed path
  logic [PC_WIDTH-1:0] trace[$];

  // Trace positions whose instruction, once committed, is followed by a flush to the next trace PC
  // instead of its own successor, as after a system call that returns elsewhere
  bit flush_after[int];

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
  int unsigned directed_flushes;
  int unsigned directed_notices;
  int unsigned stale_accepted;
  int unsigned patched_instructions;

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

  // Byte of new code, written when its event happens
  typedef struct {
    logic [PC_WIDTH-1:0] inst_pc;
    int                  offset;
    logic [PA_WIDTH-1:0] pa;
    logic [7:0]          value;
  } patch_t;

  // Flush that a test asks the back end for, with the code it rewrites
  bit directed_flush_pending;
  bit directed_flush_cache;
  patch_t flush_patches[$];

  // Eviction notice that a test asks the L1I for, with the code it rewrites
  bit directed_notice_pending;
  logic [PA_WIDTH-1:0] directed_notice_paddr;
  bit directed_notice_flush;
  patch_t notice_patches[$];

  // Uops of rewritten instructions that stay acceptable until the next back-end redirect
  uop_t stale_uop[logic [PC_WIDTH-1:0]][$];
  bit stale_armed;

  // Commit update that a test plans for one cycle; without replace the back end's own is sent
  typedef struct {
    bit                         replace;
    bit                         valid;
    logic [FTQ_INDEX_WIDTH-1:0] index;
  } commit_plan_t;

  // Report a failure
  function automatic void fail(string message);
    /*verilator no_inline_task*/
    error_count++;
    $error("test failure: %s", message);
  endfunction

  // Require a condition at the end of a test
  function automatic void require(bit condition, string message);
    /*verilator no_inline_task*/
    if (!condition) fail({"requirement not met: ", message});
  endfunction

  function automatic bit trap_logged(logic [PC_WIDTH-1:0] pc, trap_cause_e cause,
                                     logic [PC_WIDTH-1:0] tval);
    /*verilator no_inline_task*/
    foreach (trap_log[i]) begin
      if (trap_log[i].pc == pc && trap_log[i].cause == cause && trap_log[i].tval == tval) return 1;
    end
    return 0;
  endfunction

  // Write the patched bytes of one instruction's halfwords, or put the old ones back
  function automatic void write_halves(ref patch_t patches[$], input logic [PC_WIDTH-1:0] pc, input bit low,
                                       input bit high, ref logic [7:0] old_bytes[$]);
    /*verilator no_inline_task*/
    foreach (patches[i]) begin
      if (patches[i].inst_pc != pc) continue;
      if (patches[i].offset < 2 ? low : high) kh_ref_pkg::mem_write_byte(patches[i].pa, patches[i].value);
      else kh_ref_pkg::mem_write_byte(patches[i].pa, old_bytes[i]);
    end
  endfunction

  // Write patched bytes. If asked, keep the uops that the old bytes give, and those of a 32-bit
  // instruction whose two halfwords are read in different windows, one before and one after
  function automatic void apply_patches(ref patch_t patches[$], input bit keep_stale);
    /*verilator no_inline_task*/
    logic [7:0] old_bytes[$];
    bit seen[logic [PC_WIDTH-1:0]];
    foreach (patches[i]) old_bytes.push_back(kh_ref_pkg::mem_read_byte(patches[i].pa));
    foreach (patches[i]) begin
      logic [PC_WIDTH-1:0] pc;
      pc = patches[i].inst_pc;
      if (seen.exists(pc)) continue;
      seen[pc] = 1;
      patched_instructions++;
      if (!keep_stale) continue;
      stale_uop[pc].push_back(kh_ref_pkg::expected_uop(pc));
      write_halves(patches, pc, 1'b0, 1'b1, old_bytes);
      stale_uop[pc].push_back(kh_ref_pkg::expected_uop(pc));
      write_halves(patches, pc, 1'b1, 1'b0, old_bytes);
      stale_uop[pc].push_back(kh_ref_pkg::expected_uop(pc));
      write_halves(patches, pc, 1'b0, 1'b0, old_bytes);
    end
    foreach (patches[i]) kh_ref_pkg::mem_write_byte(patches[i].pa, patches[i].value);
    if (keep_stale && patches.size() > 0) stale_armed = 1;
    patches.delete();
  endfunction

  // Read the knobs that a test line can override
  function automatic void read_knob_plusargs();
    /*verilator no_inline_task*/
    void'($value$plusargs("l1i_min_latency=%d", l1i_min_latency));
    void'($value$plusargs("l1i_max_latency=%d", l1i_max_latency));
    void'($value$plusargs("l1i_ready_percent=%d", l1i_ready_percent));
    void'($value$plusargs("itlb_min_latency=%d", itlb_min_latency));
    void'($value$plusargs("itlb_max_latency=%d", itlb_max_latency));
    void'($value$plusargs("itlb_ready_percent=%d", itlb_ready_percent));
    void'($value$plusargs("evict_percent=%d", evict_percent));
    void'($value$plusargs("rename_stall_percent=%d", rename_stall_percent));
    void'($value$plusargs("rename_burst_percent=%d", rename_burst_percent));
    void'($value$plusargs("commit_latency=%d", commit_latency));
    void'($value$plusargs("mispredict_max_delay=%d", mispredict_max_delay));
    void'($value$plusargs("flush_permille=%d", flush_permille));
    void'($value$plusargs("flush_pair_permille=%d", flush_pair_permille));
    void'($value$plusargs("flush_triple_permille=%d", flush_triple_permille));
    void'($value$plusargs("target_fault_permille=%d", target_fault_permille));
    void'($value$plusargs("apb_permille=%d", apb_permille));
    void'($value$plusargs("safe_pin_permille=%d", safe_pin_permille));
    void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
    void'($value$plusargs("trap_cache_flush=%d", trap_cache_flush));
    void'($value$plusargs("max_errors=%d", max_errors));
    void'($value$plusargs("code_evict_permille=%d", code_evict_permille));
    void'($value$plusargs("patch_percent=%d", patch_percent));
    void'($value$plusargs("fill_flush_permille=%d", fill_flush_permille));
    void'($value$plusargs("switch_flush_percent=%d", switch_flush_percent));
    if ($test$plusargs("flip_ready")) flip_ready_inputs = 1;
    if (l1i_min_latency < 1) l1i_min_latency = 1;
    if (itlb_min_latency < 1) itlb_min_latency = 1;
    if (l1i_max_latency < l1i_min_latency) l1i_max_latency = l1i_min_latency;
    if (itlb_max_latency < itlb_min_latency) itlb_max_latency = itlb_min_latency;
    if (mispredict_max_delay < 1) mispredict_max_delay = 1;
    if (l1i_ready_percent < 1) l1i_ready_percent = 1;
    if (itlb_ready_percent < 1) itlb_ready_percent = 1;
    if (rename_stall_percent > 95) rename_stall_percent = 95;
  endfunction

  function automatic void print_knobs();
    /*verilator no_inline_task*/
    $display("knobs: l1i_lat %0d..%0d ready %0d%%, itlb_lat %0d..%0d ready %0d%%, rename stall %0d%% burst %0d%%",
             l1i_min_latency, l1i_max_latency, l1i_ready_percent, itlb_min_latency, itlb_max_latency,
             itlb_ready_percent,
             rename_stall_percent, rename_burst_percent);
    $display("knobs: commit latency %0d, mispredict delay 1..%0d, flush %0d/1000, flush pair %0d/1000, flush triple %0d/1000, target fault %0d/1000",
             commit_latency, mispredict_max_delay, flush_permille, flush_pair_permille, flush_triple_permille,
             target_fault_permille);
    $display("knobs: evict %0d%%, apb %0d/1000, safe pin %0d/1000, watchdog %0d cycles",
             evict_percent, apb_permille, safe_pin_permille, watchdog_cycles);
    $display("knobs: code evict %0d/1000, patch %0d%%, fill flush %0d/1000, switch flush %0d%%",
             code_evict_permille, patch_percent, fill_flush_permille, switch_flush_percent);
  endfunction

endpackage
