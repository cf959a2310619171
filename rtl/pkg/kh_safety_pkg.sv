// Safety controller types

package kh_safety_pkg;

  import kh_pkg::*;

  // Arrays under maintenance, numbered as their fault sources
  localparam int unsigned ARRAYS = 11;
  localparam int unsigned BPU_ARRAYS = 9;
  localparam int unsigned UOP_CACHE_ARRAYS = 2;
  localparam int unsigned TAGE_ARRAYS = 5;
  localparam int unsigned ARRAY_ID_WIDTH = 4;

  typedef enum logic [ARRAY_ID_WIDTH-1:0] {
    ARRAY_UBTB     = 4'd0,
    ARRAY_BTB      = 4'd1,
    ARRAY_BIMODAL  = 4'd2,
    ARRAY_TAGGED_1 = 4'd3,
    ARRAY_TAGGED_2 = 4'd4,
    ARRAY_TAGGED_3 = 4'd5,
    ARRAY_TAGGED_4 = 4'd6,
    ARRAY_ITC      = 4'd7,
    ARRAY_RAS      = 4'd8,
    ARRAY_UOP_TAG  = 4'd9,
    ARRAY_UOP_LINE = 4'd10
  } array_id_e;

  // Index of the first micro-op cache array in the controller's array vectors
  localparam int unsigned UOP_CACHE_ARRAY_BASE = BPU_ARRAYS;

  // RAM arrays of the prediction pipeline, which are swept after reset, have scrub queues and may
  // have their BIST runs forced
  function automatic logic prediction_ram(array_id_e array);
    return array inside {ARRAY_BTB, ARRAY_BIMODAL, ARRAY_TAGGED_1, ARRAY_TAGGED_2, ARRAY_TAGGED_3,
                         ARRAY_TAGGED_4, ARRAY_ITC};
  endfunction

  // Fault sources of fault_event_t
  typedef enum logic [FAULT_SOURCE_WIDTH-1:0] {
    FAULT_SOURCE_UBTB         = 4'd0,
    FAULT_SOURCE_BTB          = 4'd1,
    FAULT_SOURCE_BIMODAL      = 4'd2,
    FAULT_SOURCE_TAGGED_1     = 4'd3,
    FAULT_SOURCE_TAGGED_2     = 4'd4,
    FAULT_SOURCE_TAGGED_3     = 4'd5,
    FAULT_SOURCE_TAGGED_4     = 4'd6,
    FAULT_SOURCE_ITC          = 4'd7,
    FAULT_SOURCE_RAS          = 4'd8,
    FAULT_SOURCE_UOP_TAG      = 4'd9,
    FAULT_SOURCE_UOP_LINE     = 4'd10,
    FAULT_SOURCE_ERROR_LIMIT  = 4'd11,
    FAULT_SOURCE_RETIRE_LIMIT = 4'd12,
    FAULT_SOURCE_REQUEST      = 4'd13,
    FAULT_SOURCE_PIN          = 4'd14,
    FAULT_SOURCE_BIST_LATE    = 4'd15
  } fault_source_e;

  localparam int unsigned FAULT_SOURCES = 2 ** FAULT_SOURCE_WIDTH;

  // Severities of fault_event_t
  typedef enum logic [1:0] {
    SEVERITY_CORRECTED = 2'd0,
    SEVERITY_DETECTED  = 2'd1,
    SEVERITY_RETIRED   = 2'd2,
    SEVERITY_FATAL     = 2'd3
  } fault_severity_e;

  localparam int unsigned SEVERITIES = 4;
  localparam int unsigned FAULT_BITS = FAULT_SOURCES * SEVERITIES;

  typedef logic [SEVERITIES-1:0] severity_mask_t;
  typedef logic [FAULT_BITS-1:0] fault_bits_t;

  // Sticky status bit of a source and severity
  function automatic int unsigned fault_bit(fault_source_e source, fault_severity_e severity);
    return SEVERITIES * int'(source) + int'(severity);
  endfunction

  // Maintenance port geometry, sized for the largest array
  localparam int unsigned MAINT_BANK_WIDTH = 2;
  localparam int unsigned MAINT_ROW_WIDTH = 10;
  localparam int unsigned MAINT_SLICE_ROWS = 64;
  localparam int unsigned MAINT_SLICE_ROW_WIDTH = 6;
  localparam int unsigned MAINT_SLICE_WIDTH = MAINT_ROW_WIDTH - MAINT_SLICE_ROW_WIDTH;
  localparam int unsigned MAINT_BIT_WIDTH = 10;
  localparam int unsigned MAINT_GROUPS = 8;
  localparam int unsigned MAINT_READ_LATENCY = 2;
  localparam int unsigned MAINT_SCRUB_LATENCY_MAX = 4;

  typedef enum logic [1:0] {
    MAINT_WRITE      = 2'd0,
    MAINT_READ       = 2'd1,
    MAINT_SCRUB      = 2'd2,
    MAINT_INVALIDATE = 2'd3
  } maint_op_e;

  // Request from the controller, where forced takes the bank over every other user
  typedef struct packed {
    maint_op_e                   op;
    logic                        forced;
    logic                        all_banks;
    logic                        background;
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
  } maint_request_t;

  // Outcome of a read or a scrub, whose mismatch fields are zero for a scrub
  typedef struct packed {
    maint_op_e                   op;
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
    logic                        mismatch;
    logic [MAINT_GROUPS-1:0]     mismatch_groups;
    logic [MAINT_BIT_WIDTH-1:0]  mismatch_bit;
  } maint_response_t;

  // Rows of the slice under test
  typedef struct packed {
    logic                         valid;
    logic [MAINT_BANK_WIDTH-1:0]  bank;
    logic [MAINT_SLICE_WIDTH-1:0] slice;
  } maint_offline_t;

  // Errors found by a lookup, one report a cycle per array
  localparam int unsigned ERROR_UNITS = 32;
  localparam int unsigned ERROR_INDEX_WIDTH = 11;
  localparam int unsigned ERROR_INCREMENT_WIDTH = 7;
  localparam int unsigned ERROR_COUNT_WIDTH = 16;

  typedef struct packed {
    logic                         valid;
    logic [ERROR_INDEX_WIDTH-1:0] index;
    logic [ERROR_UNITS-1:0]       corrected;
    logic [ERROR_UNITS-1:0]       detected;
  } array_error_t;

  // Controller to array
  typedef struct packed {
    logic           request_valid;
    maint_request_t request;
    maint_offline_t offline;
  } array_maint_t;

  // Array to controller
  typedef struct packed {
    logic            request_ready;
    logic            response_valid;
    maint_response_t response;
    logic            offline_ready;
    array_error_t    error;
  } array_report_t;

  // Slice schedule
  localparam int unsigned SLICES = 92;
  localparam int unsigned SLICE_INDEX_WIDTH = 7;
  localparam int unsigned MARCH_OPERATIONS = 10;
  localparam int unsigned SLICE_INTERVAL_WIDTH = 24;
  localparam logic [SLICE_INTERVAL_WIDTH-1:0] SLICE_INTERVAL_RESET = 24'd40_960;
  localparam logic [SLICE_INTERVAL_WIDTH-1:0] SLICE_INTERVAL_MIN = 24'd1_024;
  localparam int unsigned FORCE_MARGIN = 16;
  localparam int unsigned RERUN_LIMIT = 4;

  // Last hard fault found by BIST
  typedef struct packed {
    array_id_e                   array;
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
    logic [MAINT_BIT_WIDTH-1:0]  bit_index;
  } bist_fault_t;

  // Scrub queues of the RAM arrays of the prediction pipeline
  localparam int unsigned SCRUB_QUEUE_DEPTH = 8;
  localparam int unsigned SCRUB_HOLD_LEVEL = 2;

  // Way retirement of the main BTB
  localparam int unsigned RETIRE_WAYS = kh_bpu_pkg::BTB_WAYS;
  localparam int unsigned WAY_COUNT_WIDTH = 8;
  localparam int unsigned WAY_DECAY_WIDTH = 15;
  localparam int unsigned RETIRE_LIMIT_WIDTH = 3;
  localparam int unsigned BTB_SET_INDEX_WIDTH = kh_bpu_pkg::BTB_SET_WIDTH;

  typedef logic [RETIRE_WAYS-1:0] retire_mask_t;

  typedef struct packed {
    logic                           valid;
    logic [BTB_SET_INDEX_WIDTH-1:0] set;
  } uncorrectable_record_t;

  // Resume point shown by delivery for a safe-state restart
  typedef struct packed {
    logic                       halted;
    logic                       entry_valid;
    logic [FTQ_INDEX_WIDTH-1:0] entry;
    logic [PC_WIDTH-1:0]        pc;
  } resume_point_t;

  // Register offsets
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONTROL = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAFE_CONTROL = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAFE_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SLICE_INTERVAL = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BIST_CONTROL = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BIST_STATUS = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BIST_FAULT = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BIST_SLICE = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_STATUS_0 = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_STATUS_1 = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_COUNT = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_LIMIT = 12'h034;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAY_COUNT = 12'h038;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAY_LIMIT = 12'h03C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RETIRE = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RETIRE_LIMIT = 12'h044;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNCORRECTABLE_0 = 12'h048;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_UNCORRECTABLE_1 = 12'h04C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_DECODE_UOPS = 12'h050;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CACHE_UOPS = 12'h054;

  localparam logic [APB_DATA_WIDTH-1:0] REG_ID_VALUE = 32'h4B48_0100;

  // Register values seen by the controller. The fields safe_request, reenable and error_clear
  // are the strobes of a write in its access phase, and predict_enable_next is the value that
  // predict_enable takes at the next clock edge.
  typedef struct packed {
    logic                                        predict_enable;
    logic                                        predict_enable_next;
    logic                                        ucache_enable;
    severity_mask_t                              event_enable;
    severity_mask_t                              pending_enable;
    logic                                        safe_request;
    logic                                        reenable;
    logic [SLICE_INTERVAL_WIDTH-1:0]             slice_interval;
    logic                                        bist_enable;
    fault_bits_t                                 error_status;
    fault_bits_t                                 error_clear;
    logic [ERROR_COUNT_WIDTH-1:0]                corrected_count;
    logic [ERROR_COUNT_WIDTH-1:0]                detected_count;
    logic [ERROR_COUNT_WIDTH-1:0]                corrected_limit;
    logic [ERROR_COUNT_WIDTH-1:0]                detected_limit;
    logic [RETIRE_WAYS-1:0][WAY_COUNT_WIDTH-1:0] way_count;
    logic [WAY_COUNT_WIDTH-1:0]                  way_limit;
    retire_mask_t                                retired_ways;
    logic [RETIRE_LIMIT_WIDTH-1:0]               retire_limit;
    uncorrectable_record_t [RETIRE_WAYS-1:0]     last_uncorrectable;
  } regs_control_t;

  // Hardware updates from the controller. The record, set and increment fields act for one
  // cycle.
  typedef struct packed {
    logic                                            init_done;
    logic                                            safe_state;
    logic                                            bist_running;
    logic                                            fault_pending;
    logic                                            pin;
    logic                                            event_queued;
    logic                                            clean_pass;
    logic                                            reenable_latched;
    logic                                            safe_entry_record;
    fault_source_e                                   safe_source;
    fault_bits_t                                     error_set;
    logic [ERROR_INCREMENT_WIDTH-1:0]                corrected_increment;
    logic [ERROR_INCREMENT_WIDTH-1:0]                detected_increment;
    logic [RETIRE_WAYS-1:0][1:0]                     way_increment;
    logic                                            way_decay;
    retire_mask_t                                    retire_set;
    logic [RETIRE_WAYS-1:0]                          uncorrectable_record;
    logic [RETIRE_WAYS-1:0][BTB_SET_INDEX_WIDTH-1:0] uncorrectable_set;
    logic                                            pass_record;
    logic                                            transient_record;
    logic                                            bist_fault_record;
    bist_fault_t                                     bist_fault;
    logic [SLICE_INDEX_WIDTH-1:0]                    slice;
    logic                                            rerun;
    logic                                            late_record;
  } regs_status_t;

endpackage
