// Register block checker

module kh_regs_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                                 apb_ifu_psel,
    input logic                                 apb_ifu_penable,
    input logic                                 apb_ifu_pwrite,
    input logic          [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input logic          [  APB_DATA_WIDTH-1:0] apb_ifu_pwdata,
    input logic          [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input logic          [  APB_DATA_WIDTH-1:0] ifu_apb_prdata,
    input logic                                 ifu_apb_pready,
    input logic                                 ifu_apb_pslverr,
    input regs_control_t                        regs_safety_control,
    input regs_status_t                         safety_regs_status,

    // State
    input logic                                    access,
    input logic                                    refused,
    input logic                                    write_taken,
    input fault_bits_t                             error_status_q,
    input fault_bits_t                             error_clear,
    input retire_mask_t                            retire_q,
    input logic                                    bist_fault_valid_q,
    input uncorrectable_record_t [RETIRE_WAYS-1:0] uncorrectable_q
);

  default clocking checker_clock @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Check reset and the handshake
  ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !ifu_apb_pready);

  ready_after_reset :
  assert property (disable iff (1'b0) rst_n && $past(rst_n) |-> ifu_apb_pready);

  inputs_known :
  assert property (!$isunknown({apb_ifu_psel, apb_ifu_penable}));

  access_known :
  assert property (apb_ifu_psel |-> !$isunknown(
      {apb_ifu_pwrite, apb_ifu_paddr}
  ) && (!apb_ifu_pwrite || !$isunknown(
      {apb_ifu_pwdata, apb_ifu_pstrb}
  )));

  answer_known :
  assert property (!$isunknown({ifu_apb_pready, ifu_apb_pslverr, ifu_apb_prdata}));

  error_only_in_access :
  assert property (ifu_apb_pslverr |-> apb_ifu_psel && apb_ifu_penable);

  refused_read_is_zero :
  assert property (access && refused |-> ifu_apb_pslverr && ifu_apb_prdata == '0);

  unaligned_refused :
  assert property (access && apb_ifu_paddr[1:0] != 2'b00 |-> ifu_apb_pslverr);

  partial_write_refused :
  assert property (access && apb_ifu_pwrite && apb_ifu_pstrb != '1 |-> ifu_apb_pslverr);

  // Check the strobes to the controller
  strobes_from_writes :
  assert property (regs_safety_control.safe_request || regs_safety_control.reenable ||
                   (|regs_safety_control.error_clear) |->
                   write_taken);

  // Check the rules of a write meeting a hardware update
  sticky_bits_follow :
  assert property (1'b1 ##1 error_status_q == (($past(
      error_status_q
  ) & ~$past(
      error_clear
  )) | $past(
      safety_regs_status.error_set
  )));

  retirement_kept :
  assert property (1'b1 ##1 (retire_q & $past(
      safety_regs_status.retire_set
  )) == $past(
      safety_regs_status.retire_set
  ));

  bist_fault_record_wins :
  assert property (safety_regs_status.bist_fault_record |=> bist_fault_valid_q);

  uncorrectable_record_wins :
  assert property (1'b1 ##1 (($past(
      safety_regs_status.uncorrectable_record
  ) & ~{uncorrectable_q[3].valid, uncorrectable_q[2].valid, uncorrectable_q[1].valid,
        uncorrectable_q[0].valid}) == '0));

  control_shows_state :
  assert property (regs_safety_control.error_status == error_status_q &&
                   regs_safety_control.retired_ways == retire_q);

  // Cover the cases of a write meeting an update
  clear_meets_set_seen :
  cover property (|(error_clear & safety_regs_status.error_set));

  retire_write_meets_set_seen :
  cover property (write_taken && apb_ifu_paddr == REG_RETIRE && (|safety_regs_status.retire_set));

  fault_clear_meets_record_seen :
  cover property (write_taken && apb_ifu_paddr == REG_BIST_FAULT && apb_ifu_pwdata[31] &&
                  safety_regs_status.bist_fault_record);

  count_write_meets_increment_seen :
  cover property (write_taken && apb_ifu_paddr == REG_ERROR_COUNT &&
                  (|safety_regs_status.corrected_increment));

  refused_write_seen :
  cover property (access && apb_ifu_pwrite && refused);

endmodule
