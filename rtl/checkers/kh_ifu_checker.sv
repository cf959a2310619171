// Top-level port checker

module kh_ifu_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // iTLB requests
    input logic                      ifu_itlb_req_valid,
    input logic                      itlb_ifu_req_ready,
    input logic [      PC_WIDTH-1:0] ifu_itlb_req_vaddr,
    input logic [FETCH_ID_WIDTH-1:0] ifu_itlb_req_id,

    // L1I requests
    input logic                      ifu_l1i_req_valid,
    input logic                      l1i_ifu_req_ready,
    input logic [      PA_WIDTH-1:0] ifu_l1i_req_paddr,
    input logic [FETCH_ID_WIDTH-1:0] ifu_l1i_req_id,
    input logic                      ifu_l1i_evict_ready,

    // Rename
    input logic [RENAME_WIDTH-1:0] ifu_rename_valid,

    // APB and safety manager
    input logic ifu_apb_pready,
    input logic ifu_apb_pslverr,
    input logic ifu_sm_fault_valid,
    input logic ifu_sm_fault_pending,
    input logic ifu_sm_safe_state,

    // Redirect sources and the squash that each unit joins
    input logic                    be_ifu_redirect_valid,
    input backend_redirect_t       be_ifu_redirect,
    input logic                    safety_ftq_restart_valid,
    input logic                    safety_safe_state,
    input resume_point_t           deliver_ftq_resume,
    input logic                    deliver_ftq_redirect_valid,
    input decoder_redirect_t       deliver_ftq_redirect,
    input squash_t           [4:0] unit_squash,
    input logic                    ucache_early_valid
);

  // Contiguous from lane 0
  function automatic logic contiguous(input logic [RENAME_WIDTH-1:0] valid);
    logic [RENAME_WIDTH:0] extended;
    extended = {1'b0, valid};
    return (extended & (extended + 1'b1)) == '0;
  endfunction

  // Every valid and ready low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !ifu_itlb_req_valid && !ifu_l1i_req_valid && !ifu_l1i_evict_ready
      && ifu_rename_valid == '0 && !ifu_apb_pready && !ifu_sm_fault_valid);

  // No X on valids and levels
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        ifu_itlb_req_valid,
        ifu_l1i_req_valid,
        ifu_l1i_evict_ready,
        ifu_rename_valid,
        ifu_apb_pready,
        ifu_apb_pslverr,
        ifu_sm_fault_valid,
        ifu_sm_fault_pending,
        ifu_sm_safe_state
      }
  ));

  // Rename lanes
  a_rename_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous(ifu_rename_valid));

  // Requests held with stable payload until ready
  a_itlb_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifu_itlb_req_valid && !itlb_ifu_req_ready |=>
      ifu_itlb_req_valid && $stable(
      ifu_itlb_req_vaddr
  ) && $stable(
      ifu_itlb_req_id
  ));
  a_l1i_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ifu_l1i_req_valid && !l1i_ifu_req_ready |=>
      ifu_l1i_req_valid && $stable(
      ifu_l1i_req_paddr
  ) && $stable(
      ifu_l1i_req_id
  ));

  // No X on request payloads
  a_itlb_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) ifu_itlb_req_valid |-> !$isunknown(
      {ifu_itlb_req_vaddr, ifu_itlb_req_id}
  ));
  a_l1i_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) ifu_l1i_req_valid |-> !$isunknown(
      {ifu_l1i_req_paddr, ifu_l1i_req_id}
  ));

  // Rank the redirects as the squash did when the FTQ broadcast all of them: back end, safe-state
  // restart, decoder
  logic          restart_taken;
  squash_t       expected_squash;
  logic          expected_early;

  assign restart_taken = safety_ftq_restart_valid && !deliver_ftq_resume.halted;
  assign expected_squash.valid = be_ifu_redirect_valid || restart_taken ||
      deliver_ftq_redirect_valid;
  assign expected_squash.from_backend = be_ifu_redirect_valid;
  assign expected_squash.target = be_ifu_redirect_valid ? be_ifu_redirect.target :
      restart_taken ? deliver_ftq_resume.pc : deliver_ftq_redirect.target;
  assign expected_early = expected_squash.valid && !(restart_taken && !be_ifu_redirect_valid) &&
      !safety_safe_state &&
      !(be_ifu_redirect_valid && be_ifu_redirect.target_fault != TARGET_FAULT_NONE);

  // Every unit joins the same squash, field by field, in every cycle
  for (genvar unit = 0; unit < 5; unit++) begin : g_unit
    a_joined_squash :
    assert property (@(posedge clk) disable iff (!rst_n) unit_squash[unit] === expected_squash);
  end

  // The cache looks up early exactly where the FTQ's broadcast asked for it
  a_joined_early :
  assert property (@(posedge clk) disable iff (!rst_n) ucache_early_valid === expected_early);

endmodule
