// Stand-in for kh_regs in the safety unit testbench
//
// The ports are those of the contract, and the register map and its update rules follow
// doc/registers.rst. The strobes safe_request and reenable and the mask error_clear act in the
// cycle of the write's access phase.

/* verilator lint_off DECLFILENAME */
module kh_regs
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        apb_ifu_psel,
    input  logic                        apb_ifu_penable,
    input  logic                        apb_ifu_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_ifu_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_ifu_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_ifu_pstrb,
    input  logic [                 2:0] apb_ifu_pprot,
    output logic [  APB_DATA_WIDTH-1:0] ifu_apb_prdata,
    output logic                        ifu_apb_pready,
    output logic                        ifu_apb_pslverr,

    output regs_control_t regs_safety_control,
    input  regs_status_t  safety_regs_status,

    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count
);

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  function automatic logic [15:0] add16(logic [15:0] base, int unsigned increment);
    int unsigned sum = int'(base) + increment;
    return sum > 16'hFFFF ? 16'hFFFF : 16'(sum);
  endfunction

  function automatic logic [7:0] add8(logic [7:0] base, int unsigned increment);
    int unsigned sum = int'(base) + increment;
    return sum > 8'hFF ? 8'hFF : 8'(sum);
  endfunction

  regs_status_t status;
  assign status = safety_regs_status;

  // Stored fields
  logic                                        predict_enable_q;
  logic                                        ucache_enable_q;
  severity_mask_t                              event_enable_q;
  severity_mask_t                              pending_enable_q;
  logic [SLICE_INTERVAL_WIDTH-1:0]             interval_q;
  logic                                        bist_enable_q;
  fault_bits_t                                 error_status_q;
  logic [15:0]                                 corrected_q;
  logic [15:0]                                 detected_q;
  logic [15:0]                                 corrected_limit_q;
  logic [15:0]                                 detected_limit_q;
  logic [RETIRE_WAYS-1:0][WAY_COUNT_WIDTH-1:0] way_count_q;
  logic [WAY_COUNT_WIDTH-1:0]                  way_limit_q;
  retire_mask_t                                retired_q;
  logic [RETIRE_LIMIT_WIDTH-1:0]               retire_limit_q;
  uncorrectable_record_t [RETIRE_WAYS-1:0]     record_q;
  fault_source_e                               source_q;
  logic [15:0]                                 entries_q;
  logic [15:0]                                 passes_q;
  logic [15:0]                                 transients_q;
  logic                                        fault_valid_q;
  bist_fault_t                                 fault_q;
  logic [7:0]                                  late_q;

  // Decode the access
  logic  access;
  logic  known;
  logic  read_only;
  logic  error;
  logic  write;
  word_t wdata;
  word_t rdata;

  always_comb begin
    access    = apb_ifu_psel && apb_ifu_penable;
    known     = 1'b1;
    read_only = 1'b0;
    rdata     = '0;
    case (apb_ifu_paddr)
      REG_ID: begin
        rdata     = REG_ID_VALUE;
        read_only = 1'b1;
      end
      REG_CONTROL:
      rdata = {16'b0, pending_enable_q, event_enable_q, 6'b0, ucache_enable_q, predict_enable_q};
      REG_STATUS: begin
        rdata = {26'b0, status.event_queued, status.pin, status.fault_pending,
                 status.bist_running, status.safe_state, status.init_done};
        read_only = 1'b1;
      end
      REG_SAFE_CONTROL: rdata = {30'b0, status.reenable_latched, 1'b0};
      REG_SAFE_STATUS: begin
        rdata = {entries_q, 8'b0, source_q, 1'b0, status.reenable_latched, status.clean_pass,
                 status.safe_state};
        read_only = 1'b1;
      end
      REG_SLICE_INTERVAL: rdata = {8'b0, interval_q};
      REG_BIST_CONTROL: rdata = {31'b0, bist_enable_q};
      REG_BIST_STATUS: begin
        rdata     = {transients_q, passes_q};
        read_only = 1'b1;
      end
      REG_BIST_FAULT:
      rdata = {fault_valid_q, 5'b0, fault_q.array, fault_q.bank, fault_q.row, fault_q.bit_index};
      REG_BIST_SLICE: begin
        rdata     = {8'b0, late_q, 7'b0, status.rerun, 1'b0, status.slice};
        read_only = 1'b1;
      end
      REG_ERROR_STATUS_0: rdata = error_status_q[31:0];
      REG_ERROR_STATUS_1: rdata = error_status_q[63:32];
      REG_ERROR_COUNT: rdata = {detected_q, corrected_q};
      REG_ERROR_LIMIT: rdata = {detected_limit_q, corrected_limit_q};
      REG_WAY_COUNT: rdata = way_count_q;
      REG_WAY_LIMIT: rdata = {24'b0, way_limit_q};
      REG_RETIRE: rdata = {28'b0, retired_q};
      REG_RETIRE_LIMIT: rdata = {29'b0, retire_limit_q};
      REG_UNCORRECTABLE_0:
      rdata = {record_q[1].valid, 5'b0, record_q[1].set, record_q[0].valid, 5'b0, record_q[0].set};
      REG_UNCORRECTABLE_1:
      rdata = {record_q[3].valid, 5'b0, record_q[3].set, record_q[2].valid, 5'b0, record_q[2].set};
      REG_DECODE_UOPS: begin
        rdata     = deliver_regs_decode_count;
        read_only = 1'b1;
      end
      REG_CACHE_UOPS: begin
        rdata     = deliver_regs_cache_count;
        read_only = 1'b1;
      end
      default: known = 1'b0;
    endcase
    error = !known || (apb_ifu_pwrite && (apb_ifu_pstrb != 4'hF || read_only));
    write = access && apb_ifu_pwrite && !error;
    wdata = apb_ifu_pwdata;
  end

  assign ifu_apb_pready  = rst_n;
  assign ifu_apb_pslverr = access && error;
  assign ifu_apb_prdata  = access && !error && !apb_ifu_pwrite ? rdata : '0;

  function automatic logic written(logic [APB_ADDR_WIDTH-1:0] offset);
    return write && apb_ifu_paddr == offset;
  endfunction

  // Values seen by the controller
  always_comb begin
    regs_safety_control                     = '0;
    regs_safety_control.predict_enable      = predict_enable_q;
    regs_safety_control.predict_enable_next = written(REG_CONTROL) ? wdata[0] : predict_enable_q;
    regs_safety_control.ucache_enable       = ucache_enable_q;
    regs_safety_control.event_enable        = event_enable_q;
    regs_safety_control.pending_enable      = pending_enable_q;
    regs_safety_control.safe_request        = written(REG_SAFE_CONTROL) && wdata[0];
    regs_safety_control.reenable            = written(REG_SAFE_CONTROL) && wdata[1];
    regs_safety_control.slice_interval      = interval_q;
    regs_safety_control.bist_enable         = bist_enable_q;
    regs_safety_control.error_status        = error_status_q;
    regs_safety_control.error_clear[31:0]   = written(REG_ERROR_STATUS_0) ? wdata : '0;
    regs_safety_control.error_clear[63:32]  = written(REG_ERROR_STATUS_1) ? wdata : '0;
    regs_safety_control.corrected_count     = corrected_q;
    regs_safety_control.detected_count      = detected_q;
    regs_safety_control.corrected_limit     = corrected_limit_q;
    regs_safety_control.detected_limit      = detected_limit_q;
    regs_safety_control.way_count           = way_count_q;
    regs_safety_control.way_limit           = way_limit_q;
    regs_safety_control.retired_ways        = retired_q;
    regs_safety_control.retire_limit        = retire_limit_q;
    regs_safety_control.last_uncorrectable  = record_q;
  end

  // Writes, and the hardware updates of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_enable_q  <= 1'b1;
      ucache_enable_q   <= 1'b1;
      event_enable_q    <= 4'hF;
      pending_enable_q  <= 4'hE;
      interval_q        <= SLICE_INTERVAL_RESET;
      bist_enable_q     <= 1'b1;
      error_status_q    <= '0;
      corrected_q       <= '0;
      detected_q        <= '0;
      corrected_limit_q <= '0;
      detected_limit_q  <= '0;
      way_count_q       <= '0;
      way_limit_q       <= 8'h40;
      retired_q         <= '0;
      retire_limit_q    <= 3'd2;
      record_q          <= '0;
      source_q          <= FAULT_SOURCE_UBTB;
      entries_q         <= '0;
      passes_q          <= '0;
      transients_q      <= '0;
      fault_valid_q     <= 1'b0;
      fault_q           <= '0;
      late_q            <= '0;
    end else begin
      if (written(REG_CONTROL)) begin
        predict_enable_q <= wdata[0];
        ucache_enable_q  <= wdata[1];
        event_enable_q   <= wdata[11:8];
        pending_enable_q <= wdata[15:12];
      end
      if (written(REG_SLICE_INTERVAL)) interval_q <= wdata[23:0];
      if (written(REG_BIST_CONTROL)) bist_enable_q <= wdata[0];
      if (written(REG_ERROR_LIMIT)) begin
        corrected_limit_q <= wdata[15:0];
        detected_limit_q  <= wdata[31:16];
      end
      if (written(REG_WAY_LIMIT)) way_limit_q <= wdata[7:0];
      if (written(REG_RETIRE_LIMIT)) retire_limit_q <= wdata[2:0];

      error_status_q <= (error_status_q & ~regs_safety_control.error_clear) | status.error_set;
      corrected_q <= add16(written(REG_ERROR_COUNT) ? wdata[15:0] : corrected_q,
                           int'(status.corrected_increment));
      detected_q <= add16(written(REG_ERROR_COUNT) ? wdata[31:16] : detected_q,
                          int'(status.detected_increment));
      for (int unsigned w = 0; w < RETIRE_WAYS; w++) begin
        if (status.way_decay && status.way_increment[w] == 0 && !written(REG_WAY_COUNT) &&
            way_count_q[w] != 0)
          way_count_q[w] <= way_count_q[w] - 1'b1;
        else
          way_count_q[w] <= add8(written(REG_WAY_COUNT) ? wdata[8*w+:8] : way_count_q[w],
                                 int'(status.way_increment[w]));
      end
      retired_q <= (written(REG_RETIRE) ? wdata[3:0] : retired_q) | status.retire_set;
      for (int unsigned w = 0; w < RETIRE_WAYS; w++) begin
        if (status.uncorrectable_record[w]) begin
          record_q[w].valid <= 1'b1;
          record_q[w].set   <= status.uncorrectable_set[w];
        end else if (written(w < 2 ? REG_UNCORRECTABLE_0 : REG_UNCORRECTABLE_1) &&
                     wdata[16*(w%2)+15]) begin
          record_q[w].valid <= 1'b0;
        end
      end

      if (status.safe_entry_record) begin
        source_q <= status.safe_source;
        if (entries_q != 16'hFFFF) entries_q <= entries_q + 1'b1;
      end
      if (status.pass_record) passes_q <= passes_q + 1'b1;
      if (status.transient_record && transients_q != 16'hFFFF) transients_q <= transients_q + 1'b1;
      if (status.late_record && late_q != 8'hFF) late_q <= late_q + 1'b1;
      if (status.bist_fault_record) begin
        fault_valid_q <= 1'b1;
        fault_q       <= status.bist_fault;
      end else if (written(REG_BIST_FAULT) && wdata[31]) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{apb_ifu_pprot, wdata};

endmodule
/* verilator lint_on DECLFILENAME */
