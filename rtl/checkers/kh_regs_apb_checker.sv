// APB answer checker

module kh_regs_apb_checker
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                 apb_ifu_psel,
    input logic                                 apb_ifu_penable,
    input logic                                 apb_ifu_pwrite,
    input logic          [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input logic          [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input logic          [  APB_DATA_WIDTH-1:0] ifu_apb_prdata,
    input logic                                 ifu_apb_pready,
    input logic                                 ifu_apb_pslverr,
    input regs_control_t                        regs_safety_control
);

  default clocking checker_clock @(posedge clk);
  endclocking

  // Register map as the register table gives it, read-only where every field is RO
  logic mapped;
  logic read_only_register;

  always_comb begin
    mapped = 1'b1;
    read_only_register = 1'b0;
    case (apb_ifu_paddr)
      12'h000, 12'h008, 12'h010, 12'h01C, 12'h024, 12'h050, 12'h054: read_only_register = 1'b1;
      12'h004, 12'h00C, 12'h014, 12'h018, 12'h020, 12'h028, 12'h02C, 12'h030, 12'h034, 12'h038,
          12'h03C, 12'h040, 12'h044, 12'h048, 12'h04C:
      read_only_register = 1'b0;
      default: mapped = 1'b0;
    endcase
  end

  logic access_phase;
  logic error_expected;
  logic control_strobe;

  assign access_phase = apb_ifu_psel && apb_ifu_penable;
  assign error_expected = !mapped ||
      (apb_ifu_pwrite && (read_only_register || apb_ifu_pstrb != 4'hF));
  assign control_strobe = regs_safety_control.safe_request || regs_safety_control.reenable ||
      (|regs_safety_control.error_clear);

  // Accept nothing in reset
  apb_no_ready_in_reset :
  assert property (!rst_n |-> !ifu_apb_pready);
  apb_no_error_in_reset :
  assert property (!rst_n |-> !ifu_apb_pslverr);
  apb_no_write_in_reset :
  assert property (!rst_n |-> !control_strobe);

  // Refuse exactly the unmapped, read-only and partial writes
  apb_error_exactly :
  assert property (disable iff (!rst_n)
                   ifu_apb_pslverr == (access_phase && ifu_apb_pready && error_expected));
  apb_refused_read_zero :
  assert property (disable iff (!rst_n) ifu_apb_pslverr |-> ifu_apb_prdata == '0);
  apb_refused_write_no_strobe :
  assert property (disable iff (!rst_n) access_phase && error_expected |-> !control_strobe);

  // Cover each refusal
  unmapped_refused_seen :
  cover property (disable iff (!rst_n) access_phase && ifu_apb_pready && !mapped);
  read_only_write_refused_seen :
  cover property (disable iff (!rst_n)
                  access_phase && ifu_apb_pready && apb_ifu_pwrite && mapped && read_only_register);
  partial_write_refused_seen :
  cover property (disable iff (!rst_n)
                  access_phase && ifu_apb_pready && apb_ifu_pwrite && mapped && !read_only_register
                  && apb_ifu_pstrb != 4'hF);

endmodule
