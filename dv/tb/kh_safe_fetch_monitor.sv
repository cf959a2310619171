// Safe-state fetch monitor

module kh_safe_fetch_monitor
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  itlb_req_valid,
    input logic                                  itlb_req_ready,
    input logic        [      PC_WIDTH-1:0]      itlb_req_vaddr,
    input logic        [FETCH_ID_WIDTH-1:0]      itlb_req_id,
    input logic                                  itlb_resp_valid,
    input logic                                  itlb_resp_page_fault,
    input logic                                  itlb_resp_access_fault,
    input logic                                  l1i_req_valid,
    input logic                                  l1i_req_ready,
    input logic        [FETCH_ID_WIDTH-1:0]      l1i_req_id,
    input logic                                  l1i_resp_valid,
    input logic        [   WINDOW_BITS-1:0]      l1i_resp_data,
    input l1i_status_e [   CHUNK_COUNT-1:0]      l1i_resp_status,
    input logic                                  redirect_valid,
    input logic                                  safe_state
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned RECENT_WINDOWS = 4;

  // A window requested in safe state, from its first iTLB request to its L1I answer
  typedef struct {
    logic [PC_WIDTH-1:0]       vaddr;
    logic [FETCH_ID_WIDTH-1:0] id;
    longint unsigned           start;
    bit                        current;
    bit                        translated;
    bit                        l1i_taken;
    bit                        done;
    bit                        answered;
    bit                        uncorrectable;
    logic [WINDOW_BITS-1:0]    data;
  } window_t;

  window_t windows[int];
  int serial;
  int shown_serial;
  int itlb_queue[$];
  int l1i_queue[$];
  int path[$];

  longint unsigned cycle;
  longint unsigned safe_rise_cycle;
  bit last_safe;
  bit itlb_held;

  // Figures for the report
  int unsigned safe_windows;
  int unsigned jump_restarts;
  int unsigned refetch_restarts;
  int unsigned old_requests_most;
  int unsigned entries;

  function automatic string describe(int index);
    /*verilator no_inline_task*/
    return $sformatf("%h (ID %0d, iTLB request from cycle %0d)", windows[index].vaddr, windows[index].id,
                     windows[index].start);
  endfunction

  // Second halfword of a straddler at the end of a window, from the reference memory
  function automatic logic [15:0] next_halfword(logic [PC_WIDTH-1:0] pc);
    /*verilator no_inline_task*/
    logic [PPN_WIDTH-1:0] ppn;
    logic page_fault, access_fault;
    kh_ref_pkg::translate(pc, ppn, page_fault, access_fault);
    if (page_fault || access_fault) return 16'h0;
    return kh_ref_pkg::mem_read_halfword({ppn, pc[PAGE_OFFSET_WIDTH-1:0]});
  endfunction

  // A direct jump at any halfword of an answered window that lands in the target window. Every
  // halfword is tried because the monitor does not know where the block entered the window.
  function automatic bit jumps_to(int index, logic [PC_WIDTH-1:0] target_window);
    /*verilator no_inline_task*/
    for (int half = 0; half < WINDOW_HALFWORDS; half++) begin
      logic [PC_WIDTH-1:0] pc;
      logic [15:0] low;
      logic [31:0] bits;
      uop_t uop;
      pc = windows[index].vaddr + PC_WIDTH'(2 * half);
      low = windows[index].data[16*half+:16];
      if (low[1:0] != 2'b11) bits = {16'h0, low};
      else if (half < WINDOW_HALFWORDS - 1) bits = {windows[index].data[16*(half+1)+:16], low};
      else bits = {next_halfword(pc + 2), low};
      uop = kh_ref_pkg::decode(pc, bits);
      if (uop.trap || !(uop.cfi inside {CFI_JUMP, CFI_CALL})) continue;
      if (window_base(pc + {{(PC_WIDTH - 32) {uop.imm[31]}}, uop.imm}) == target_window) return 1;
    end
    return 0;
  endfunction

  // A decoder redirect can restart the path while later windows are out: at a direct jump of a
  // recent window, or at a recent window again after an uncorrectable status
  function automatic int restart_kind(logic [PC_WIDTH-1:0] target_window);
    /*verilator no_inline_task*/
    bit uncorrectable = 0;
    bit recent = 0;
    for (int i = path.size() - 1; i >= 0 && i >= int'(path.size()) - int'(RECENT_WINDOWS); i--) begin
      if (!windows.exists(path[i])) continue;
      if (windows[path[i]].answered && jumps_to(path[i], target_window)) return 1;
      if (windows[path[i]].uncorrectable) uncorrectable = 1;
      if (windows[path[i]].vaddr == target_window) recent = 1;
    end
    return (uncorrectable && recent) ? 2 : 0;
  endfunction

  function automatic void leave_path();
    /*verilator no_inline_task*/
    foreach (windows[index]) windows[index].current = 0;
    path.delete();
  endfunction

  // A new window of the current path
  function automatic void open_window();
    /*verilator no_inline_task*/
    window_t window;
    int busy[$];
    int old_requests = 0;
    foreach (windows[index]) if (windows[index].current && !windows[index].done) busy.push_back(index);
    if (busy.size() > 0) begin
      int kind = restart_kind(itlb_req_vaddr);
      if (kind == 0)
        fail($sformatf("cycle %0d: safe-state iTLB request for %h while the window %s of the current path has no L1I answer",
                       cycle, itlb_req_vaddr, describe(busy[0])));
      else if (kind == 1) jump_restarts++;
      else refetch_restarts++;
      foreach (busy[i]) windows[busy[i]].current = 0;
    end
    foreach (itlb_queue[i]) if (!windows.exists(itlb_queue[i]) || !windows[itlb_queue[i]].current) old_requests++;
    foreach (l1i_queue[i]) if (!windows.exists(l1i_queue[i]) || !windows[l1i_queue[i]].current) old_requests++;
    if (old_requests > old_requests_most) old_requests_most = old_requests;
    window = '{default: '0};
    window.vaddr = itlb_req_vaddr;
    window.id = itlb_req_id;
    window.start = cycle;
    window.current = 1;
    serial++;
    windows[serial] = window;
    shown_serial = serial;
    path.push_back(serial);
    safe_windows++;
    prune();
  endfunction

  // Keep the windows of the current path still out and the recent ones
  function automatic void prune();
    /*verilator no_inline_task*/
    int keep[int];
    int drop[$];
    while (path.size() > RECENT_WINDOWS) void'(path.pop_front());
    foreach (path[i]) keep[path[i]] = 1;
    foreach (windows[index])
      if ((windows[index].done || !windows[index].current) && !keep.exists(index)) drop.push_back(index);
    foreach (drop[i]) windows.delete(drop[i]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows.delete();
      itlb_queue.delete();
      l1i_queue.delete();
      path.delete();
      shown_serial = -1;
      last_safe = 0;
      itlb_held = 0;
      cycle = 0;
    end else begin
      cycle++;

      // Entry and exit
      if (safe_state === 1'b1 && !last_safe) begin
        safe_rise_cycle = cycle;
        entries++;
        leave_path();
      end
      if (safe_state !== 1'b1 && last_safe) begin
        leave_path();
        windows.delete();
      end
      last_safe = safe_state === 1'b1;

      // Responses, matched to requests in order
      if (itlb_resp_valid === 1'b1 && itlb_queue.size() > 0) begin
        automatic int index = itlb_queue.pop_front();
        if (windows.exists(index)) begin
          if (itlb_resp_page_fault || itlb_resp_access_fault) windows[index].done = 1;
          else windows[index].translated = 1;
        end
      end
      if (l1i_resp_valid === 1'b1 && l1i_queue.size() > 0) begin
        automatic int index = l1i_queue.pop_front();
        if (windows.exists(index)) begin
          windows[index].done = 1;
          windows[index].answered = 1;
          windows[index].data = l1i_resp_data;
          foreach (l1i_resp_status[chunk])
            if (l1i_resp_status[chunk] == L1I_UNCORRECTABLE) windows[index].uncorrectable = 1;
        end
      end

      // A request that first shows after the restart cycle belongs to safe-state fetch
      if (itlb_req_valid === 1'b1 && !itlb_held) begin
        if (last_safe && cycle > safe_rise_cycle) open_window();
        else shown_serial = -1;
      end
      if (itlb_req_valid === 1'b1 && itlb_req_ready === 1'b1) begin
        itlb_queue.push_back(shown_serial);
        shown_serial = -1;
      end
      itlb_held = itlb_req_valid === 1'b1 && itlb_req_ready !== 1'b1;

      // The L1I request of a translated window, by its ID
      if (l1i_req_valid === 1'b1 && l1i_req_ready === 1'b1) begin
        automatic int found = -1;
        foreach (windows[index])
          if (windows[index].id == l1i_req_id && windows[index].translated && !windows[index].l1i_taken
              && !windows[index].done)
            found = index;
        if (found >= 0) windows[found].l1i_taken = 1;
        l1i_queue.push_back(found);
      end

      // Requests shown up to a back-end redirect belong to the old path
      if (redirect_valid === 1'b1) leave_path();
    end
  end

  function automatic void report();
    /*verilator no_inline_task*/
    if (entries == 0) return;
    $display("safe fetch: %0d entries, %0d safe-state windows, %0d restarts at a jump and %0d refetches while a window was out, at most %0d old-path iTLB and L1I requests out at a new request",
             entries, safe_windows, jump_restarts, refetch_restarts, old_requests_most);
  endfunction

endmodule
