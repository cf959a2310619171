// APB register block

module kh_regs
  import kh_pkg::*;
  import kh_safety_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // Controller
    output regs_control_t regs_safety_control,
    input  regs_status_t  safety_regs_status,

    // Delivered-uop counters
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_decode_count,
    input logic [PERF_COUNTER_WIDTH-1:0] deliver_regs_cache_count
);

  localparam int unsigned LATE_WIDTH = 8;
  localparam int unsigned SET_FIELD_SPACING = 16;
  localparam int unsigned VALID_FIELD_BIT = 15;
  localparam int unsigned BIST_FAULT_VALID_BIT = 31;
  localparam logic [APB_DATA_WIDTH/8-1:0] FULL_STROBE = '1;

  typedef logic [ERROR_COUNT_WIDTH-1:0] count_t;
  typedef logic [WAY_COUNT_WIDTH-1:0] way_count_t;
  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // Reset values of the writable fields
  localparam severity_mask_t EVENT_ENABLE_RESET = 4'hF;
  localparam severity_mask_t PENDING_ENABLE_RESET = 4'hE;
  localparam way_count_t WAY_LIMIT_RESET = 8'h40;
  localparam logic [RETIRE_LIMIT_WIDTH-1:0] RETIRE_LIMIT_RESET = 3'd2;

  // Counter steps
  function automatic count_t add_saturate(count_t base, logic [ERROR_INCREMENT_WIDTH-1:0] step);
    logic [ERROR_COUNT_WIDTH:0] sum;
    sum = {1'b0, base} + (ERROR_COUNT_WIDTH + 1)'(step);
    return sum[ERROR_COUNT_WIDTH] ? '1 : sum[ERROR_COUNT_WIDTH-1:0];
  endfunction

  function automatic way_count_t add_way_saturate(way_count_t base, logic [1:0] step);
    logic [WAY_COUNT_WIDTH:0] sum;
    sum = {1'b0, base} + (WAY_COUNT_WIDTH + 1)'(step);
    return sum[WAY_COUNT_WIDTH] ? '1 : sum[WAY_COUNT_WIDTH-1:0];
  endfunction

  // Hold PREADY low in reset
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!ready_q) begin
      ready_q <= 1'b1;
    end
  end

  // Decode the address
  logic  access;
  logic  known;
  logic  read_only;
  logic  refused;
  logic  write_taken;
  word_t write_data;

  assign access     = apb_ifu_psel && apb_ifu_penable && ready_q;
  assign write_data = apb_ifu_pwdata;

  always_comb begin
    known     = 1'b1;
    read_only = 1'b0;
    case (apb_ifu_paddr)
      REG_ID, REG_STATUS, REG_SAFE_STATUS, REG_BIST_STATUS, REG_BIST_SLICE, REG_DECODE_UOPS,
          REG_CACHE_UOPS:
      read_only = 1'b1;
      REG_CONTROL, REG_SAFE_CONTROL, REG_SLICE_INTERVAL, REG_BIST_CONTROL, REG_BIST_FAULT,
          REG_ERROR_STATUS_0, REG_ERROR_STATUS_1, REG_ERROR_COUNT, REG_ERROR_LIMIT, REG_WAY_COUNT,
          REG_WAY_LIMIT, REG_RETIRE, REG_RETIRE_LIMIT, REG_UNCORRECTABLE_0, REG_UNCORRECTABLE_1:
      read_only = 1'b0;
      default: known = 1'b0;
    endcase
  end

  assign refused = !known || (apb_ifu_pwrite && (read_only || apb_ifu_pstrb != FULL_STROBE));
  assign write_taken = access && apb_ifu_pwrite && !refused;

  // Pick the register written
  logic write_control;
  logic write_safe_control;
  logic write_slice_interval;
  logic write_bist_control;
  logic write_bist_fault;
  logic write_error_status_0;
  logic write_error_status_1;
  logic write_error_count;
  logic write_error_limit;
  logic write_way_count;
  logic write_way_limit;
  logic write_retire;
  logic write_retire_limit;
  logic write_uncorrectable_0;
  logic write_uncorrectable_1;

  assign write_control         = write_taken && apb_ifu_paddr == REG_CONTROL;
  assign write_safe_control    = write_taken && apb_ifu_paddr == REG_SAFE_CONTROL;
  assign write_slice_interval  = write_taken && apb_ifu_paddr == REG_SLICE_INTERVAL;
  assign write_bist_control    = write_taken && apb_ifu_paddr == REG_BIST_CONTROL;
  assign write_bist_fault      = write_taken && apb_ifu_paddr == REG_BIST_FAULT;
  assign write_error_status_0  = write_taken && apb_ifu_paddr == REG_ERROR_STATUS_0;
  assign write_error_status_1  = write_taken && apb_ifu_paddr == REG_ERROR_STATUS_1;
  assign write_error_count     = write_taken && apb_ifu_paddr == REG_ERROR_COUNT;
  assign write_error_limit     = write_taken && apb_ifu_paddr == REG_ERROR_LIMIT;
  assign write_way_count       = write_taken && apb_ifu_paddr == REG_WAY_COUNT;
  assign write_way_limit       = write_taken && apb_ifu_paddr == REG_WAY_LIMIT;
  assign write_retire          = write_taken && apb_ifu_paddr == REG_RETIRE;
  assign write_retire_limit    = write_taken && apb_ifu_paddr == REG_RETIRE_LIMIT;
  assign write_uncorrectable_0 = write_taken && apb_ifu_paddr == REG_UNCORRECTABLE_0;
  assign write_uncorrectable_1 = write_taken && apb_ifu_paddr == REG_UNCORRECTABLE_1;

  // Control fields
  logic                                      predict_enable_q;
  logic                                      ucache_enable_q;
  severity_mask_t                            event_enable_q;
  severity_mask_t                            pending_enable_q;
  logic           [SLICE_INTERVAL_WIDTH-1:0] slice_interval_q;
  logic                                      bist_enable_q;
  count_t                                    corrected_limit_q;
  count_t                                    detected_limit_q;
  way_count_t                                way_limit_q;
  logic           [  RETIRE_LIMIT_WIDTH-1:0] retire_limit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_enable_q <= 1'b1;
      ucache_enable_q  <= 1'b1;
      event_enable_q   <= EVENT_ENABLE_RESET;
      pending_enable_q <= PENDING_ENABLE_RESET;
    end else if (write_control) begin
      predict_enable_q <= write_data[0];
      ucache_enable_q  <= write_data[1];
      event_enable_q   <= write_data[11:8];
      pending_enable_q <= write_data[15:12];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_interval_q <= SLICE_INTERVAL_RESET;
    end else if (write_slice_interval) begin
      slice_interval_q <= write_data[SLICE_INTERVAL_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_enable_q <= 1'b1;
    end else if (write_bist_control) begin
      bist_enable_q <= write_data[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_limit_q <= '0;
      detected_limit_q  <= '0;
    end else if (write_error_limit) begin
      corrected_limit_q <= write_data[15:0];
      detected_limit_q  <= write_data[31:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_limit_q <= WAY_LIMIT_RESET;
    end else if (write_way_limit) begin
      way_limit_q <= write_data[WAY_COUNT_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_limit_q <= RETIRE_LIMIT_RESET;
    end else if (write_retire_limit) begin
      retire_limit_q <= write_data[RETIRE_LIMIT_WIDTH-1:0];
    end
  end

  // Sticky status: a bit set by hardware in the cycle of its clear stays set
  fault_bits_t error_status_q;
  fault_bits_t error_clear;
  fault_bits_t error_status_next;
  logic        error_status_load;

  assign error_clear = {
    write_error_status_1 ? write_data : word_t'(0), write_error_status_0 ? write_data : word_t'(0)
  };
  assign error_status_next = (error_status_q & ~error_clear) | safety_regs_status.error_set;
  assign error_status_load = write_error_status_0 || write_error_status_1 ||
      (|safety_regs_status.error_set);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_status_q <= '0;
    end else if (error_status_load) begin
      error_status_q <= error_status_next;
    end
  end

  // Error counters: the written value plus the increment of the same cycle
  count_t corrected_count_q;
  count_t detected_count_q;
  count_t corrected_base;
  count_t detected_base;
  logic   error_count_load;

  assign corrected_base = write_error_count ? write_data[15:0] : corrected_count_q;
  assign detected_base = write_error_count ? write_data[31:16] : detected_count_q;
  assign error_count_load = write_error_count || (|safety_regs_status.corrected_increment) ||
      (|safety_regs_status.detected_increment);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_count_q <= '0;
      detected_count_q  <= '0;
    end else if (error_count_load) begin
      corrected_count_q <= add_saturate(corrected_base, safety_regs_status.corrected_increment);
      detected_count_q  <= add_saturate(detected_base, safety_regs_status.detected_increment);
    end
  end

  // Corrected errors of each BTB way
  way_count_t [RETIRE_WAYS-1:0] way_count_q;
  way_count_t [RETIRE_WAYS-1:0] way_count_next;
  logic                         way_count_load;

  // Count corrected errors per way and let each count decay by one at every decay strobe, unless
  // the way counts or is written in that cycle
  always_comb begin
    way_count_load = write_way_count || safety_regs_status.way_decay;
    for (int unsigned way = 0; way < RETIRE_WAYS; way++) begin
      way_count_next[way] = add_way_saturate(
        write_way_count ? write_data[way*WAY_COUNT_WIDTH+:WAY_COUNT_WIDTH] : way_count_q[way],
        safety_regs_status.way_increment[way]
      );
      if (!write_way_count && safety_regs_status.way_increment[way] == '0 &&
          safety_regs_status.way_decay && way_count_q[way] != '0) begin
        way_count_next[way] = way_count_q[way] - 1'b1;
      end
      way_count_load = way_count_load || (|safety_regs_status.way_increment[way]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_count_q <= '0;
    end else if (way_count_load) begin
      way_count_q <= way_count_next;
    end
  end

  // Retired ways: a hardware retirement is never undone by a write in its cycle
  retire_mask_t retire_q;
  logic         retire_load;

  assign retire_load = write_retire || (|safety_regs_status.retire_set);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= '0;
    end else if (retire_load) begin
      retire_q <= (write_retire ? write_data[RETIRE_WAYS-1:0] : retire_q) |
          safety_regs_status.retire_set;
    end
  end

  // Last uncorrectable error of each way: a new record wins over a clear
  uncorrectable_record_t [RETIRE_WAYS-1:0] uncorrectable_q;
  uncorrectable_record_t [RETIRE_WAYS-1:0] uncorrectable_next;
  logic                  [RETIRE_WAYS-1:0] uncorrectable_load;

  always_comb begin
    for (int unsigned way = 0; way < RETIRE_WAYS; way++) begin
      logic written;
      logic clear;
      written = (way < 2) ? write_uncorrectable_0 : write_uncorrectable_1;
      clear = written && write_data[(way%2)*SET_FIELD_SPACING+VALID_FIELD_BIT];
      uncorrectable_next[way] = uncorrectable_q[way];
      if (safety_regs_status.uncorrectable_record[way]) begin
        uncorrectable_next[way].valid = 1'b1;
        uncorrectable_next[way].set   = safety_regs_status.uncorrectable_set[way];
      end else if (clear) begin
        uncorrectable_next[way].valid = 1'b0;
      end
      uncorrectable_load[way] = safety_regs_status.uncorrectable_record[way] || clear;
    end
  end

  for (genvar way = 0; way < RETIRE_WAYS; way++) begin : g_uncorrectable
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uncorrectable_q[way] <= '0;
      end else if (uncorrectable_load[way]) begin
        uncorrectable_q[way] <= uncorrectable_next[way];
      end
    end
  end

  // Last BIST hard fault: a new record wins over a clear
  logic        bist_fault_valid_q;
  bist_fault_t bist_fault_q;
  logic        bist_fault_clear;

  assign bist_fault_clear = write_bist_fault && write_data[BIST_FAULT_VALID_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_fault_valid_q <= 1'b0;
    end else if (safety_regs_status.bist_fault_record || bist_fault_clear) begin
      bist_fault_valid_q <= safety_regs_status.bist_fault_record;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bist_fault_q <= '0;
    end else if (safety_regs_status.bist_fault_record) begin
      bist_fault_q <= safety_regs_status.bist_fault;
    end
  end

  // Safe-state entries
  fault_source_e safe_source_q;
  count_t        entries_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safe_source_q <= FAULT_SOURCE_UBTB;
      entries_q     <= '0;
    end else if (safety_regs_status.safe_entry_record) begin
      safe_source_q <= safety_regs_status.safe_source;
      entries_q     <= add_saturate(entries_q, ERROR_INCREMENT_WIDTH'(1));
    end
  end

  // BIST counts
  count_t                  passes_q;
  count_t                  transients_q;
  logic   [LATE_WIDTH-1:0] late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q <= '0;
    end else if (safety_regs_status.pass_record) begin
      passes_q <= passes_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transients_q <= '0;
    end else if (safety_regs_status.transient_record) begin
      transients_q <= add_saturate(transients_q, ERROR_INCREMENT_WIDTH'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else if (safety_regs_status.late_record && late_q != '1) begin
      late_q <= late_q + 1'b1;
    end
  end

  // Read the addressed register
  word_t read_value;

  always_comb begin
    read_value = '0;
    case (apb_ifu_paddr)
      REG_ID:             read_value = REG_ID_VALUE;
      REG_CONTROL: begin
        read_value[0]     = predict_enable_q;
        read_value[1]     = ucache_enable_q;
        read_value[11:8]  = event_enable_q;
        read_value[15:12] = pending_enable_q;
      end
      REG_STATUS: begin
        read_value[0] = safety_regs_status.init_done;
        read_value[1] = safety_regs_status.safe_state;
        read_value[2] = safety_regs_status.bist_running;
        read_value[3] = safety_regs_status.fault_pending;
        read_value[4] = safety_regs_status.pin;
        read_value[5] = safety_regs_status.event_queued;
      end
      REG_SAFE_CONTROL:   read_value[1] = safety_regs_status.reenable_latched;
      REG_SAFE_STATUS: begin
        read_value[0]     = safety_regs_status.safe_state;
        read_value[1]     = safety_regs_status.clean_pass;
        read_value[2]     = safety_regs_status.reenable_latched;
        read_value[7:4]   = safe_source_q;
        read_value[31:16] = entries_q;
      end
      REG_SLICE_INTERVAL: read_value[SLICE_INTERVAL_WIDTH-1:0] = slice_interval_q;
      REG_BIST_CONTROL:   read_value[0] = bist_enable_q;
      REG_BIST_STATUS:    read_value = {transients_q, passes_q};
      REG_BIST_FAULT: begin
        read_value[9:0]   = bist_fault_q.bit_index;
        read_value[19:10] = bist_fault_q.row;
        read_value[21:20] = bist_fault_q.bank;
        read_value[25:22] = bist_fault_q.array;
        read_value[31]    = bist_fault_valid_q;
      end
      REG_BIST_SLICE: begin
        read_value[6:0]   = safety_regs_status.slice;
        read_value[8]     = safety_regs_status.rerun;
        read_value[23:16] = late_q;
      end
      REG_ERROR_STATUS_0: read_value = error_status_q[31:0];
      REG_ERROR_STATUS_1: read_value = error_status_q[63:32];
      REG_ERROR_COUNT:    read_value = {detected_count_q, corrected_count_q};
      REG_ERROR_LIMIT:    read_value = {detected_limit_q, corrected_limit_q};
      REG_WAY_COUNT:      read_value = way_count_q;
      REG_WAY_LIMIT:      read_value[WAY_COUNT_WIDTH-1:0] = way_limit_q;
      REG_RETIRE:         read_value[RETIRE_WAYS-1:0] = retire_q;
      REG_RETIRE_LIMIT:   read_value[RETIRE_LIMIT_WIDTH-1:0] = retire_limit_q;
      REG_UNCORRECTABLE_0: begin
        read_value[9:0]   = uncorrectable_q[0].set;
        read_value[15]    = uncorrectable_q[0].valid;
        read_value[25:16] = uncorrectable_q[1].set;
        read_value[31]    = uncorrectable_q[1].valid;
      end
      REG_UNCORRECTABLE_1: begin
        read_value[9:0]   = uncorrectable_q[2].set;
        read_value[15]    = uncorrectable_q[2].valid;
        read_value[25:16] = uncorrectable_q[3].set;
        read_value[31]    = uncorrectable_q[3].valid;
      end
      REG_DECODE_UOPS:    read_value = deliver_regs_decode_count;
      REG_CACHE_UOPS:     read_value = deliver_regs_cache_count;
      default:            read_value = '0;
    endcase
  end

  // Answer the access phase
  assign ifu_apb_pready  = ready_q;
  assign ifu_apb_pslverr = access && refused;
  assign ifu_apb_prdata  = (access && !apb_ifu_pwrite && !refused) ? read_value : '0;

  // Show the values to the controller
  always_comb begin
    regs_safety_control                     = '0;
    regs_safety_control.predict_enable      = predict_enable_q;
    regs_safety_control.predict_enable_next = write_control ? write_data[0] : predict_enable_q;
    regs_safety_control.ucache_enable       = ucache_enable_q;
    regs_safety_control.event_enable        = event_enable_q;
    regs_safety_control.pending_enable      = pending_enable_q;
    regs_safety_control.safe_request        = write_safe_control && write_data[0];
    regs_safety_control.reenable            = write_safe_control && write_data[1];
    regs_safety_control.slice_interval      = slice_interval_q;
    regs_safety_control.bist_enable         = bist_enable_q;
    regs_safety_control.error_status        = error_status_q;
    regs_safety_control.error_clear         = error_clear;
    regs_safety_control.corrected_count     = corrected_count_q;
    regs_safety_control.detected_count      = detected_count_q;
    regs_safety_control.corrected_limit     = corrected_limit_q;
    regs_safety_control.detected_limit      = detected_limit_q;
    regs_safety_control.way_count           = way_count_q;
    regs_safety_control.way_limit           = way_limit_q;
    regs_safety_control.retired_ways        = retire_q;
    regs_safety_control.retire_limit        = retire_limit_q;
    regs_safety_control.last_uncorrectable  = uncorrectable_q;
  end

  // PPROT is ignored, and PSTRB matters only on a write
  logic unused_pprot;

  assign unused_pprot = ^apb_ifu_pprot;

endmodule
