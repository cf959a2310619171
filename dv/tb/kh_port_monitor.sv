// Port protocol monitor

module kh_port_monitor
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          itlb_req_valid,
    input logic                          itlb_req_ready,
    input logic [      PC_WIDTH-1:0]     itlb_req_vaddr,
    input logic [FETCH_ID_WIDTH-1:0]     itlb_req_id,
    input logic                          itlb_resp_valid,
    input logic [FETCH_ID_WIDTH-1:0]     itlb_resp_id,
    input logic [     PPN_WIDTH-1:0]     itlb_resp_ppn,
    input logic                          itlb_resp_page_fault,
    input logic                          itlb_resp_access_fault,
    input logic                          l1i_req_valid,
    input logic                          l1i_req_ready,
    input logic [      PA_WIDTH-1:0]     l1i_req_paddr,
    input logic [FETCH_ID_WIDTH-1:0]     l1i_req_id,
    input logic                          l1i_resp_valid,
    input logic                          evict_ready,
    input logic [  RENAME_WIDTH-1:0]     rename_valid,
    input uop_t [  RENAME_WIDTH-1:0]     rename_uop,
    input logic                          rename_ready,
    input logic                          redirect_valid,
    input backend_redirect_t             redirect,
    input logic                          apb_pready,
    input logic                          sm_fault_valid,
    input logic                          sm_fault_ready,
    input fault_event_t                  sm_fault
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned FETCH_SLOTS = 8;

  // Requests without a response, and the translation that each ID last returned. A request that
  // was outstanding or held at a back-end redirect is old, and its response is dropped.
  typedef struct {
    logic [PC_WIDTH-1:0]       vaddr;
    logic [FETCH_ID_WIDTH-1:0] id;
    bit                        old;
  } itlb_request_t;

  itlb_request_t itlb_outstanding[$];
  int unsigned l1i_outstanding;
  int unsigned itlb_outstanding_most;
  int unsigned l1i_outstanding_most;
  logic [PA_WIDTH-1:0] translated_window[logic [FETCH_ID_WIDTH-1:0]];
  int unsigned l1i_requests_checked;

  // Handshake state of the previous cycle
  bit itlb_waiting;
  logic [PC_WIDTH-1:0] itlb_vaddr_held;
  logic [FETCH_ID_WIDTH-1:0] itlb_id_held;
  bit l1i_waiting;
  logic [PA_WIDTH-1:0] l1i_paddr_held;
  logic [FETCH_ID_WIDTH-1:0] l1i_id_held;
  bit sm_waiting;
  fault_event_t sm_fault_held;
  bit rename_waiting;
  logic [RENAME_WIDTH-1:0] rename_valid_held;
  uop_t [RENAME_WIDTH-1:0] rename_uop_held;
  int unsigned rename_hold_checks;

  // Back-end redirect of the previous cycle, and the first lane presented after the last one
  bit redirect_last;
  longint unsigned cycle;
  longint unsigned redirect_cycle;
  bit first_lane_pending;
  logic [PC_WIDTH-1:0] first_lane_target;
  int unsigned empty_after_redirect;
  int unsigned first_lanes_checked;

  // Fetch stopped behind a target fault
  bit fault_stop;
  logic [PC_WIDTH-1:0] fault_target;
  longint unsigned fault_cycle;
  int unsigned fault_stops;

  // IDs whose last translation was dropped at a back-end redirect, and a held request that is old
  bit itlb_dropped[1 << FETCH_ID_WIDTH];
  bit itlb_held_old;
  int unsigned dropped_translations;

  function automatic void check_quiet(string when);
    /*verilator no_inline_task*/
    if (itlb_req_valid !== 1'b0) fail($sformatf("%s: ifu_itlb_req_valid is %b", when, itlb_req_valid));
    if (l1i_req_valid !== 1'b0) fail($sformatf("%s: ifu_l1i_req_valid is %b", when, l1i_req_valid));
    if (evict_ready !== 1'b0) fail($sformatf("%s: ifu_l1i_evict_ready is %b", when, evict_ready));
    if (rename_valid !== '0) fail($sformatf("%s: ifu_rename_valid is %b", when, rename_valid));
    if (apb_pready !== 1'b0) fail($sformatf("%s: ifu_apb_pready is %b", when, apb_pready));
    if (sm_fault_valid !== 1'b0) fail($sformatf("%s: ifu_sm_fault_valid is %b", when, sm_fault_valid));
  endfunction

  // Port rules around a back-end redirect, one cycle at a time. A request that stayed valid from the
  // cycle before is a held request, not a new one.
  function automatic void redirect_rules(bit itlb_new, bit l1i_new);
    /*verilator no_inline_task*/
    bit redirect_now = redirect_valid === 1'b1;

    // Lanes come from flops, so none is left in the cycle after a redirect
    if (redirect_last && rename_valid !== '0)
      fail($sformatf("cycle %0d: rename lanes %b valid in the cycle after the back-end redirect of cycle %0d", cycle,
                     rename_valid, redirect_cycle));
    else if (redirect_last) empty_after_redirect++;

    // First lane presented after a redirect is at its target
    if (first_lane_pending && rename_valid[0] === 1'b1) begin
      first_lane_pending = 0;
      first_lanes_checked++;
      if (rename_uop[0].pc !== first_lane_target)
        fail($sformatf("cycle %0d: first lane presented after the back-end redirect of cycle %0d is at %h, expected the target %h",
                       cycle, redirect_cycle, rename_uop[0].pc, first_lane_target));
    end

    // No new request from a target-fault redirect to the next one, except an iTLB request for the next target
    if (fault_stop && itlb_new && !(redirect_now && itlb_req_vaddr == window_base(redirect.target)))
      fail($sformatf("cycle %0d: iTLB request for %h after the target-fault redirect to %h in cycle %0d", cycle,
                     itlb_req_vaddr, fault_target, fault_cycle));
    if (fault_stop && l1i_new)
      fail($sformatf("cycle %0d: L1I request for %h after the target-fault redirect to %h in cycle %0d", cycle,
                     l1i_req_paddr, fault_target, fault_cycle));

    // This cycle's redirect
    if (redirect_now) begin
      redirect_cycle = cycle;
      first_lane_pending = 1;
      first_lane_target = redirect.target;
      fault_stop = redirect.target_fault != TARGET_FAULT_NONE;
      if (fault_stop) begin
        fault_target = redirect.target;
        fault_cycle = cycle;
        fault_stops++;
      end
      foreach (itlb_outstanding[i]) itlb_outstanding[i].old = 1;
      if (itlb_resp_valid === 1'b1) itlb_dropped[itlb_resp_id] = 1;
      if (itlb_req_valid === 1'b1 && itlb_req_ready !== 1'b1) itlb_held_old = 1;
    end
    redirect_last = redirect_now;
    cycle++;
  endfunction

  // Outputs fall with the asynchronous reset
  always @(negedge rst_n) begin
    #0.1;
    if (!rst_n) check_quiet("just after reset assertion");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      check_quiet("in reset");
      itlb_waiting = 0;
      l1i_waiting = 0;
      sm_waiting = 0;
      rename_waiting = 0;
      redirect_last = 0;
      first_lane_pending = 0;
      fault_stop = 0;
      itlb_held_old = 0;
      itlb_outstanding.delete();
      itlb_dropped = '{default: 0};
      l1i_outstanding = 0;
      translated_window.delete();
      cycle = 0;
    end else begin
      bit itlb_new;
      bit l1i_new;
      if ($isunknown({itlb_req_valid, l1i_req_valid, evict_ready, rename_valid, apb_pready, sm_fault_valid}))
        fail("valid or ready output unknown out of reset");
      itlb_new = itlb_req_valid && !itlb_waiting;
      l1i_new = l1i_req_valid && !l1i_waiting;

      // Requests hold valid and payload until ready
      if (itlb_waiting && (itlb_req_valid !== 1'b1 || itlb_req_vaddr !== itlb_vaddr_held || itlb_req_id !== itlb_id_held))
        fail($sformatf("iTLB request %h id %0d changed or dropped before ready", itlb_vaddr_held, itlb_id_held));
      if (l1i_waiting && (l1i_req_valid !== 1'b1 || l1i_req_paddr !== l1i_paddr_held || l1i_req_id !== l1i_id_held))
        fail($sformatf("L1I request %h id %0d changed or dropped before ready", l1i_paddr_held, l1i_id_held));
      if (sm_waiting && (sm_fault_valid !== 1'b1 || sm_fault !== sm_fault_held))
        fail("safety-manager fault event changed or dropped before ready");
      itlb_waiting = itlb_req_valid && !itlb_req_ready;
      itlb_vaddr_held = itlb_req_vaddr;
      itlb_id_held = itlb_req_id;
      l1i_waiting = l1i_req_valid && !l1i_req_ready;
      l1i_paddr_held = l1i_req_paddr;
      l1i_id_held = l1i_req_id;
      sm_waiting = sm_fault_valid && !sm_fault_ready;
      sm_fault_held = sm_fault;

      // Rename lanes held while rename is not ready, unless a redirect removed them
      if (rename_waiting) begin
        rename_hold_checks++;
        for (int lane = 0; lane < RENAME_WIDTH; lane++) begin
          if (!rename_valid_held[lane]) continue;
          if (rename_valid[lane] !== 1'b1)
            fail($sformatf("rename lane %0d (pc %h) dropped while rename_ifu_ready was low", lane,
                           rename_uop_held[lane].pc));
          else if (rename_uop[lane] !== rename_uop_held[lane])
            fail($sformatf("rename lane %0d changed while rename_ifu_ready was low: pc %h inst %h imm %h ftq %0d became pc %h inst %h imm %h ftq %0d",
                           lane, rename_uop_held[lane].pc, rename_uop_held[lane].inst, rename_uop_held[lane].imm,
                           rename_uop_held[lane].ftq_index, rename_uop[lane].pc, rename_uop[lane].inst,
                           rename_uop[lane].imm, rename_uop[lane].ftq_index));
        end
      end
      rename_waiting = rename_valid != '0 && rename_ready !== 1'b1 && redirect_valid !== 1'b1;
      rename_valid_held = rename_valid;
      rename_uop_held = rename_uop;

      // Responses first, so that an L1I request in the cycle of its translation is judged on it
      if (itlb_resp_valid === 1'b1) begin
        if (itlb_outstanding.size() == 0) begin
          fail($sformatf("iTLB response with ID %0d and no request without a response", itlb_resp_id));
        end else begin
          automatic itlb_request_t request = itlb_outstanding.pop_front();
          if (request.old) begin
            itlb_dropped[request.id] = 1;
            dropped_translations++;
          end
          if (itlb_resp_page_fault || itlb_resp_access_fault) translated_window.delete(request.id);
          else translated_window[request.id] = {itlb_resp_ppn, request.vaddr[PAGE_OFFSET_WIDTH-1:WINDOW_OFFSET_WIDTH],
                                                 WINDOW_OFFSET_WIDTH'(0)};
        end
      end
      if (l1i_resp_valid === 1'b1) begin
        if (l1i_outstanding == 0) fail("L1I response with no request without a response");
        else l1i_outstanding--;
      end

      // A dropped translation leads to no L1I request
      if (l1i_new && itlb_dropped[l1i_req_id])
        fail($sformatf("cycle %0d: L1I request for %h with ID %0d, whose translation was outstanding at a back-end redirect",
                       cycle, l1i_req_paddr, l1i_req_id));

      // An L1I request carries the window and ID of a translation without a fault
      if (l1i_new) begin
        l1i_requests_checked++;
        if (!translated_window.exists(l1i_req_id))
          fail($sformatf("L1I request for %h with ID %0d, which names no translation without a fault", l1i_req_paddr,
                         l1i_req_id));
        else if (l1i_req_paddr !== translated_window[l1i_req_id])
          fail($sformatf("L1I request for %h with ID %0d, whose translation gives %h", l1i_req_paddr, l1i_req_id,
                         translated_window[l1i_req_id]));
      end

      // At most one request a fetch-buffer slot without a response
      if (itlb_req_valid === 1'b1 && itlb_req_ready === 1'b1) begin
        itlb_request_t request;
        request.vaddr = itlb_req_vaddr;
        request.id = itlb_req_id;
        request.old = itlb_held_old;
        itlb_held_old = 0;
        itlb_outstanding.push_back(request);
        itlb_dropped[itlb_req_id] = 0;
        translated_window.delete(itlb_req_id);
      end
      if (l1i_req_valid === 1'b1 && l1i_req_ready === 1'b1) l1i_outstanding++;
      if (itlb_outstanding.size() > itlb_outstanding_most) itlb_outstanding_most = itlb_outstanding.size();
      if (l1i_outstanding > l1i_outstanding_most) l1i_outstanding_most = l1i_outstanding;
      if (itlb_outstanding.size() > FETCH_SLOTS || l1i_outstanding > FETCH_SLOTS)
        fail($sformatf("%0d iTLB and %0d L1I requests without a response, at most %0d are allowed",
                       itlb_outstanding.size(), l1i_outstanding, FETCH_SLOTS));

      // Back-end redirect rules, after this cycle's requests so that a request taken with the
      // redirect is old
      redirect_rules(itlb_new, l1i_new);

      // Request payloads
      if (itlb_req_valid && $isunknown({itlb_req_vaddr, itlb_req_id})) fail("iTLB request payload unknown");
      if (l1i_req_valid && $isunknown({l1i_req_paddr, l1i_req_id})) fail("L1I request payload unknown");

      // Rename lanes fill from lane 0
      if (((rename_valid + 1'b1) & rename_valid) != '0)
        fail($sformatf("rename lanes not contiguous from lane 0: %b", rename_valid));
    end
  end

endmodule
