// Safety controller unit testbench
//
// kh_safety runs with stand-ins of kh_bist (driven by this testbench) and kh_regs (the register map
// of doc/registers.rst). A reference model written from doc/units/safety.rst and doc/registers.rst
// predicts every output of kh_safety, the requests and gated reports seen by kh_bist and the APB
// read data in every cycle. Random traffic runs beside directed phases for the scrub queues,
// events, sticky bits, retirement, every safe-state cause and the exit. The safe-state pin is
// driven on the asynchronous input, and the model sees it two cycles later, after the synchronizer.

module tb;
  import kh_pkg::*;
  import kh_safety_pkg::*;

  localparam int unsigned REPORT_LIMIT = 30;
  localparam int unsigned SEED = 32'h5AFE_0001;
  localparam int unsigned BTB = 1;
  localparam int unsigned ITC = 7;

  typedef struct {
    logic [MAINT_BANK_WIDTH-1:0] bank;
    logic [MAINT_ROW_WIDTH-1:0]  row;
  } mrow_t;

  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_t;

  // Design ports
  logic clk;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_WIDTH-1:0] apb_paddr;
  logic [APB_DATA_WIDTH-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [APB_DATA_WIDTH-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic pin_async;
  logic pin;
  logic [1:0] pin_stages;
  logic fault_valid;
  logic fault_ready;
  fault_event_t fault;
  logic fault_pending;
  logic sm_safe_state;
  array_maint_t [ARRAYS-1:0] maint;
  array_report_t [ARRAYS-1:0] report;
  array_report_t [ARRAYS-1:0] report_drive;
  logic [ARRAYS-1:0] ready_random;
  retire_mask_t retired_ways;
  logic bpu_enable;
  logic bpu_hold;
  logic ucache_enable;
  logic ucache_flush;
  logic safe_state;
  logic restart;
  resume_point_t resume;

  kh_safety u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_ifu_psel             (apb_psel),
      .apb_ifu_penable          (apb_penable),
      .apb_ifu_pwrite           (apb_pwrite),
      .apb_ifu_paddr            (apb_paddr),
      .apb_ifu_pwdata           (apb_pwdata),
      .apb_ifu_pstrb            (apb_pstrb),
      .apb_ifu_pprot            (3'b000),
      .ifu_apb_prdata           (apb_prdata),
      .ifu_apb_pready           (apb_pready),
      .ifu_apb_pslverr          (apb_pslverr),
      .sm_ifu_safe_request_async(pin_async),
      .ifu_sm_fault_valid       (fault_valid),
      .sm_ifu_fault_ready       (fault_ready),
      .ifu_sm_fault             (fault),
      .ifu_sm_fault_pending     (fault_pending),
      .ifu_sm_safe_state        (sm_safe_state),
      .safety_array_maint       (maint),
      .array_safety_report      (report),
      .safety_retired_ways      (retired_ways),
      .safety_bpu_enable        (bpu_enable),
      .safety_bpu_hold_p0       (bpu_hold),
      .safety_ucache_enable     (ucache_enable),
      .safety_ucache_flush_valid(ucache_flush),
      .safety_safe_state        (safe_state),
      .safety_ftq_restart_valid (restart),
      .deliver_safety_resume    (resume),
      .deliver_regs_decode_count(32'h1234_5678),
      .deliver_regs_cache_count (32'h0BAD_CAFE)
  );

  // The arrays take a forced request at once and others when their random users leave the bank
  always_comb begin
    report = report_drive;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      report[a].request_ready = maint[a].request.forced || ready_random[a];
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  function automatic void report_error(string message);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR: cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  // Units each array reports
  function automatic logic [ERROR_UNITS-1:0] units_of(int unsigned a);
    /*verilator no_inline_task*/
    case (a)
      1: return 32'h0000_00FF;
      2, 3, 4, 5, 6: return 32'h0000_0003;
      7: return 32'h0000_0001;
      9, 10: return 32'h0000_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function automatic bit has_queue(int unsigned a);
    /*verilator no_inline_task*/
    return a >= BTB && a <= ITC;
  endfunction

  function automatic int unsigned ones(logic [63:0] bits);
    /*verilator no_inline_task*/
    int unsigned n = 0;
    for (int unsigned i = 0; i < 64; i++) n += bits[i];
    return n;
  endfunction

  function automatic bit in_rows(mrow_t r, logic [1:0] bank, logic [3:0] slice_number);
    /*verilator no_inline_task*/
    return r.bank == bank && r.row[9:6] == slice_number;
  endfunction

  // Scrub queues and scrubs in progress
  mrow_t       m_queue      [ARRAYS][$];
  bit          m_prog_valid [ARRAYS][4];
  logic [9:0]  m_prog_row   [ARRAYS][4];

  // Counted units, one cycle late
  int unsigned m_corrected_total;
  int unsigned m_detected_total;
  bit          m_corrected_array[ARRAYS];
  bit          m_detected_array [ARRAYS];
  logic [7:0]  m_btb_corrected;
  logic [7:0]  m_btb_detected;
  logic [9:0]  m_btb_set;
  logic        m_btb_half;

  // Registers
  bit          r_predict;
  bit          r_ucache;
  logic [3:0]  r_event_enable;
  logic [3:0]  r_pending_enable;
  logic [23:0] r_interval;
  bit          r_bist_enable;
  logic [63:0] r_status;
  int unsigned r_corrected;
  int unsigned r_detected;
  int unsigned r_corrected_limit;
  int unsigned r_detected_limit;
  int unsigned r_way_count[4];
  int unsigned m_decay_timer;
  bit          m_taken_q[ARRAYS];
  int unsigned r_way_limit;
  logic [3:0]  r_retired;
  int unsigned r_retire_limit;
  bit          r_record_valid[4];
  logic [9:0]  r_record_set[4];
  logic [3:0]  r_source;
  int unsigned r_entries;
  int unsigned r_passes;
  int unsigned r_transients;
  bit          r_fault_valid;
  bist_fault_t r_fault;
  int unsigned r_late;

  // Queue heads and pending rows as they stood at the start of the cycle
  mrow_t snapshot_head[ARRAYS];
  mrow_t snapshot_queue[ARRAYS][$];
  bit    snapshot_prog_valid[ARRAYS][4];
  logic [9:0] snapshot_prog_row[ARRAYS][4];

  // Events and levels
  logic [63:0] m_event;
  bit          m_fault_valid;
  int unsigned m_fault_bit;
  bit          m_pending;

  // Safe state
  bit          m_pin_q;
  bit          m_safe;
  bit          m_restart;
  bit          m_flush;
  bit          m_new_pass;
  bit          m_started;
  bit          m_clean;
  bit          m_reenable;
  logic [3:0]  m_entry_source;

  // Observed by the directed phases
  int unsigned m_entries_seen;
  int unsigned m_exits_seen;
  int unsigned m_retire_count_seen;
  int unsigned m_retire_record_seen;
  int unsigned m_retire_bist_seen;
  int unsigned m_refused_seen;
  int unsigned m_bist_refused_seen;
  int unsigned m_dedup_seen;
  int unsigned m_two_rows_seen;
  int unsigned m_offline_drop_seen;
  int unsigned m_events_taken;
  int unsigned m_stall_seen;
  int unsigned m_rearm_seen;

  function automatic void model_reset();
    /*verilator no_inline_task*/
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      m_queue[a].delete();
      for (int unsigned b = 0; b < 4; b++) m_prog_valid[a][b] = 1'b0;
      m_corrected_array[a] = 1'b0;
      m_detected_array[a]  = 1'b0;
    end
    m_corrected_total = 0;
    m_detected_total = 0;
    m_btb_corrected = '0;
    m_btb_detected = '0;
    m_btb_set = '0;
    m_btb_half = 1'b0;
    r_predict = 1'b1;
    r_ucache = 1'b1;
    r_event_enable = 4'hF;
    r_pending_enable = 4'hE;
    r_interval = 24'd40960;
    r_bist_enable = 1'b1;
    r_status = '0;
    r_corrected = 0;
    r_detected = 0;
    r_corrected_limit = 0;
    r_detected_limit = 0;
    for (int unsigned w = 0; w < 4; w++) begin
      r_way_count[w] = 0;
      r_record_valid[w] = 1'b0;
      r_record_set[w] = '0;
    end
    r_way_limit = 8'h40;
    r_retired = '0;
    r_retire_limit = 2;
    r_source = '0;
    r_entries = 0;
    r_passes = 0;
    r_transients = 0;
    r_fault_valid = 1'b0;
    r_fault = '0;
    r_late = 0;
    m_event = '0;
    m_fault_valid = 1'b0;
    m_fault_bit = 0;
    m_pending = 1'b0;
    m_pin_q = 1'b0;
    m_decay_timer = 0;
    foreach (m_taken_q[a]) m_taken_q[a] = 1'b0;
    m_safe = 1'b0;
    m_restart = 1'b0;
    m_flush = 1'b0;
    m_new_pass = 1'b0;
    m_started = 1'b0;
    m_clean = 1'b0;
    m_reenable = 1'b0;
    m_entry_source = '0;
  endfunction

  // Register read value and error of an access
  function automatic void register_read(input logic [11:0] addr, input bit write,
                                        input logic [3:0] strb, output logic [31:0] value,
                                        output bit error);
    /*verilator no_inline_task*/
    bit known = 1'b1;
    bit read_only = 1'b0;
    value = '0;
    case (addr)
      12'h000: begin
        value = 32'h4B48_0100;
        read_only = 1'b1;
      end
      12'h004: value = {16'b0, r_pending_enable, r_event_enable, 6'b0, r_ucache, r_predict};
      12'h008: begin
        value = {26'b0, m_fault_valid || m_event != '0, pin, m_pending,
                 u_dut.u_bist.drive.running, m_safe, u_dut.u_bist.bist_safety_init_done};
        read_only = 1'b1;
      end
      12'h00C: value = {30'b0, m_reenable, 1'b0};
      12'h010: begin
        value = {16'(r_entries), 8'b0, r_source, 1'b0, m_reenable, m_clean, m_safe};
        read_only = 1'b1;
      end
      12'h014: value = {8'b0, r_interval};
      12'h018: value = {31'b0, r_bist_enable};
      12'h01C: begin
        value = {16'(r_transients), 16'(r_passes)};
        read_only = 1'b1;
      end
      12'h020:
      value = {r_fault_valid, 5'b0, 4'(r_fault.array), r_fault.bank, r_fault.row, r_fault.bit_index};
      12'h024: begin
        value = {8'b0, 8'(r_late), 7'b0, u_dut.u_bist.drive.rerun, 1'b0,
                 u_dut.u_bist.drive.slice_index};
        read_only = 1'b1;
      end
      12'h028: value = r_status[31:0];
      12'h02C: value = r_status[63:32];
      12'h030: value = {16'(r_detected), 16'(r_corrected)};
      12'h034: value = {16'(r_detected_limit), 16'(r_corrected_limit)};
      12'h038: value = {8'(r_way_count[3]), 8'(r_way_count[2]), 8'(r_way_count[1]),
                        8'(r_way_count[0])};
      12'h03C: value = {24'b0, 8'(r_way_limit)};
      12'h040: value = {28'b0, r_retired};
      12'h044: value = {29'b0, 3'(r_retire_limit)};
      12'h048: value = {r_record_valid[1], 5'b0, r_record_set[1], r_record_valid[0], 5'b0,
                        r_record_set[0]};
      12'h04C: value = {r_record_valid[3], 5'b0, r_record_set[3], r_record_valid[2], 5'b0,
                        r_record_set[2]};
      12'h050: begin
        value = 32'h1234_5678;
        read_only = 1'b1;
      end
      12'h054: begin
        value = 32'h0BAD_CAFE;
        read_only = 1'b1;
      end
      default: known = 1'b0;
    endcase
    error = !known || (write && (strb != 4'hF || read_only));
  endfunction

  function automatic int unsigned saturate(int unsigned value, int unsigned maximum);
    /*verilator no_inline_task*/
    return value > maximum ? maximum : value;
  endfunction

  // Compare one value and count the check
  function automatic void expect_value(string name, logic [63:0] got, logic [63:0] want);
    /*verilator no_inline_task*/
    checks++;
    if (got !== want) report_error($sformatf("%s is %0h, expected %0h", name, got, want));
  endfunction

  // One cycle of the model: compare the outputs of the cycle, then step the state
  function automatic void model_cycle();
    /*verilator no_inline_task*/
    array_maint_t [ARRAYS-1:0] bist_maint;
    logic [ARRAYS-1:0] scrub;
    logic [ARRAYS-1:0] taken;
    bit hold;
    bit clear;
    logic [31:0] read_value;
    bit read_error;
    bit access;
    bit write_ok;
    logic [63:0] clear_bits;
    logic [63:0] set_bits;
    bit safe_request;
    bit reenable;
    // Counting of this cycle
    int unsigned corrected_total;
    int unsigned detected_total;
    bit corrected_array[ARRAYS];
    bit detected_array[ARRAYS];
    logic [7:0] btb_corrected;
    logic [7:0] btb_detected;
    // Retirement and causes
    logic [3:0] want;
    logic [3:0] accept;
    logic [3:0] refuse;
    int unsigned way_increment[4];
    bit record_write[4];
    logic [9:0] record_new[4];
    int unsigned retired_now;
    bit cause_bist;
    bit cause_retire;
    bit cause_limit;
    bit cause_pin;
    bit cause_request;
    bit any_cause;
    logic [3:0] source;
    bit bist_refused;
    bit hard_fault;
    bit entry;
    bit leave;
    logic [63:0] event_new;
    logic [63:0] event_left;
    int pick;

    bist_maint = u_dut.u_bist.drive_maint;

    // Requests offered to the arrays
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      bit forced;
      forced = bist_maint[a].request_valid && bist_maint[a].request.forced;
      scrub[a] = 1'b0;
      if (has_queue(a) && m_queue[a].size() > 0 && !forced) begin
        mrow_t head;
        head = m_queue[a][0];
        scrub[a] = !m_prog_valid[a][head.bank] &&
            !(bist_maint[a].offline.valid &&
              in_rows(head, bist_maint[a].offline.bank, bist_maint[a].offline.slice));
      end
      expect_value($sformatf("array %0d request_valid", a), maint[a].request_valid,
                   scrub[a] || bist_maint[a].request_valid);
      expect_value($sformatf("array %0d offline", a), maint[a].offline, bist_maint[a].offline);
      if (scrub[a]) begin
        maint_request_t want_request;
        want_request = '0;
        want_request.op = MAINT_SCRUB;
        want_request.bank = m_queue[a][0].bank;
        want_request.row = m_queue[a][0].row;
        expect_value($sformatf("array %0d scrub request", a), maint[a].request, want_request);
      end else if (bist_maint[a].request_valid) begin
        expect_value($sformatf("array %0d BIST request", a), maint[a].request,
                     bist_maint[a].request);
      end
      expect_value($sformatf("array %0d ready to BIST", a),
                   u_dut.u_bist.safety_bist_report[a].request_ready,
                   report[a].request_ready && !scrub[a]);
      expect_value($sformatf("array %0d response to BIST", a),
                   u_dut.u_bist.safety_bist_report[a].response_valid,
                   report[a].response_valid && report[a].response.op != MAINT_SCRUB);
      taken[a] = scrub[a] && report[a].request_ready;
    end

    // Hold of P0 and the slice start
    hold = u_dut.u_bist.drive.hold_p0 || m_queue[BTB].size() > 0;
    for (int unsigned b = 0; b < 4; b++) hold |= m_prog_valid[BTB][b];
    for (int unsigned a = BTB; a <= ITC; a++) hold |= m_queue[a].size() >= SCRUB_HOLD_LEVEL;
    expect_value("safety_bpu_hold_p0", bpu_hold, hold);

    clear = 1'b1;
    if (u_dut.u_bist.drive.slice_valid && has_queue(u_dut.u_bist.drive.slice_array)) begin
      int unsigned a;
      maint_offline_t s;
      a = u_dut.u_bist.drive.slice_array;
      s = u_dut.u_bist.drive.slice;
      for (int i = 0; i < m_queue[a].size(); i++) if (in_rows(m_queue[a][i], s.bank, s.slice)) clear = 1'b0;
      for (int unsigned b = 0; b < 4; b++) begin
        if (m_prog_valid[a][b] && b == s.bank && m_prog_row[a][b][9:6] == s.slice) clear = 1'b0;
      end
    end
    expect_value("safety_bist_slice_clear", u_dut.u_bist.safety_bist_slice_clear, clear);

    // Levels and modes from the state
    expect_value("ifu_sm_fault_valid", fault_valid, m_fault_valid);
    if (m_fault_valid) expect_value("ifu_sm_fault", fault, m_fault_bit);
    expect_value("ifu_sm_fault_pending", fault_pending, m_pending);
    expect_value("ifu_sm_safe_state", sm_safe_state, m_safe);
    expect_value("safety_safe_state", safe_state, m_safe);
    expect_value("safety_ftq_restart_valid", restart, m_restart);
    expect_value("safety_ucache_flush_valid", ucache_flush, m_flush);
    expect_value("safety_bist_new_pass", u_dut.u_bist.safety_bist_new_pass, m_new_pass);
    expect_value("safety_bist_safe_state", u_dut.u_bist.safety_bist_safe_state, m_safe);
    expect_value("safety_bpu_enable", bpu_enable,
                 !m_safe && u_dut.u_bist.bist_safety_init_done && r_predict);
    expect_value("safety_ucache_enable", ucache_enable, !m_safe && r_ucache);
    expect_value("safety_retired_ways", retired_ways, r_retired);
    expect_value("safety_bist_retired_ways", u_dut.u_bist.safety_bist_retired_ways, r_retired);
    expect_value("safety_bist_enable", u_dut.u_bist.safety_bist_enable, r_bist_enable);
    expect_value("safety_bist_interval", u_dut.u_bist.safety_bist_interval, r_interval);

    // APB
    access = apb_psel && apb_penable;
    register_read(apb_paddr, apb_pwrite, apb_pstrb, read_value, read_error);
    expect_value("PREADY", apb_pready, 1'b1);
    if (access) begin
      expect_value($sformatf("PSLVERR at %03h", apb_paddr), apb_pslverr, read_error);
      if (!apb_pwrite) begin
        expect_value($sformatf("PRDATA at %03h", apb_paddr), apb_prdata,
                     read_error ? 32'b0 : read_value);
      end
    end
    write_ok = access && apb_pwrite && !read_error;
    clear_bits = '0;
    if (write_ok && apb_paddr == 12'h028) clear_bits[31:0] = apb_pwdata;
    if (write_ok && apb_paddr == 12'h02C) clear_bits[63:32] = apb_pwdata;
    safe_request = write_ok && apb_paddr == 12'h00C && apb_pwdata[0];
    reenable = write_ok && apb_paddr == 12'h00C && apb_pwdata[1];

    // Count the reported units and queue their rows
    corrected_total = 0;
    detected_total = 0;
    btb_corrected = '0;
    btb_detected = '0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      array_error_t e;
      logic [31:0] corrected_units;
      logic [31:0] detected_units;
      e = report[a].error;
      corrected_units = a == BTB ? e.corrected & units_of(a) : '0;
      detected_units = e.detected & units_of(a);
      corrected_array[a] = 1'b0;
      detected_array[a] = 1'b0;
      if (!e.valid) continue;
      if (!has_queue(a)) begin
        corrected_total += ones(corrected_units);
        detected_total += ones(detected_units);
        corrected_array[a] = corrected_units != '0;
        detected_array[a] = detected_units != '0;
      end else begin
        mrow_t rows[2];
        logic [31:0] row_units[2][2];
        int unsigned row_count;
        if (a == BTB) begin
          logic [9:0] set_a;
          logic [9:0] set_b;
          set_a = e.index[9:0];
          set_b = kh_ref_pkg::reference_btb_next_set(set_a, e.index[10]);
          rows[0] = '{bank: set_a[1:0], row: 10'(set_a[9:2])};
          rows[1] = '{bank: set_b[1:0], row: 10'(set_b[9:2])};
          row_units[0][0] = corrected_units & 32'h0F;
          row_units[0][1] = detected_units & 32'h0F;
          row_units[1][0] = corrected_units & 32'hF0;
          row_units[1][1] = detected_units & 32'hF0;
          row_count = 2;
          if ((corrected_units | detected_units) & 32'h0F && (corrected_units | detected_units) &
              32'hF0) begin
            m_two_rows_seen++;
          end
        end else begin
          rows[0] = '{bank: {1'b0, e.index[0]}, row: e.index[10:1]};
          row_units[0][0] = corrected_units;
          row_units[0][1] = detected_units;
          row_count = 1;
        end
        for (int unsigned r = 0; r < row_count; r++) begin
          bit pending;
          if ((row_units[r][0] | row_units[r][1]) == '0) continue;
          pending = m_prog_valid[a][rows[r].bank] && m_prog_row[a][rows[r].bank] == rows[r].row;
          for (int i = 0; i < m_queue[a].size(); i++) if (m_queue[a][i] == rows[r]) pending = 1'b1;
          if (pending) begin
            m_dedup_seen++;
            continue;
          end
          corrected_total += ones(row_units[r][0]);
          detected_total += ones(row_units[r][1]);
          corrected_array[a] |= row_units[r][0] != '0;
          detected_array[a] |= row_units[r][1] != '0;
          if (a == BTB) begin
            btb_corrected |= row_units[r][0][7:0];
            btb_detected |= row_units[r][1][7:0];
          end
        end
      end
    end
    // Next queue: the head leaves in the cycle after it was taken, or when it is offline, then the
    // new rows
    for (int unsigned a = BTB; a <= ITC; a++) begin
      if (m_queue[a].size() > 0) begin
        if (m_taken_q[a]) void'(m_queue[a].pop_front());
        else if (bist_maint[a].offline.valid &&
                 in_rows(m_queue[a][0], bist_maint[a].offline.bank, bist_maint[a].offline.slice)) begin
          void'(m_queue[a].pop_front());
          m_offline_drop_seen++;
        end
      end
      m_taken_q[a] = taken[a];
    end
    // Pushes after the drops (rows were counted against the old queue above)
    for (int unsigned a = BTB; a <= ITC; a++) begin
      array_error_t e;
      mrow_t rows[2];
      logic [31:0] units[2];
      int unsigned row_count;
      e = report[a].error;
      if (!e.valid) continue;
      if (a == BTB) begin
        logic [9:0] set_a;
        logic [9:0] set_b;
        set_a = e.index[9:0];
        set_b = kh_ref_pkg::reference_btb_next_set(set_a, e.index[10]);
        rows[0] = '{bank: set_a[1:0], row: 10'(set_a[9:2])};
        rows[1] = '{bank: set_b[1:0], row: 10'(set_b[9:2])};
        units[0] = (e.corrected | e.detected) & 32'h0F;
        units[1] = (e.corrected | e.detected) & 32'hF0;
        row_count = 2;
      end else begin
        rows[0] = '{bank: {1'b0, e.index[0]}, row: e.index[10:1]};
        units[0] = e.detected & units_of(a);
        row_count = 1;
      end
      for (int unsigned r = 0; r < row_count; r++) begin
        if (units[r] == '0) continue;
        if (!row_was_pending(a, rows[r])) begin
          if (bist_maint[a].offline.valid &&
              in_rows(rows[r], bist_maint[a].offline.bank, bist_maint[a].offline.slice)) begin
            m_offline_drop_seen++;
          end else if (m_queue[a].size() >= SCRUB_QUEUE_DEPTH) begin
            report_error($sformatf("array %0d: row pushed into a full scrub queue", a));
          end else begin
            m_queue[a].push_back(rows[r]);
          end
        end
      end
    end

    // Scrubs in progress
    for (int unsigned a = BTB; a <= ITC; a++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        if (taken[a] && b == snapshot_head[a].bank) begin
          m_prog_valid[a][b] = 1'b1;
          m_prog_row[a][b] = snapshot_head[a].row;
        end else if (m_prog_valid[a][b]) begin
          if (report[a].response_valid && report[a].response.op == MAINT_SCRUB &&
              report[a].response.bank == b && report[a].response.row == m_prog_row[a][b]) begin
            m_prog_valid[a][b] = 1'b0;
          end else if (bist_maint[a].offline.valid && bist_maint[a].offline.bank == b &&
                       m_prog_row[a][b][9:6] == bist_maint[a].offline.slice) begin
            m_prog_valid[a][b] = 1'b0;
          end
        end
      end
    end

    // Retirement from the units counted one cycle ago
    retired_now = ones(64'(r_retired));
    want = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      bit unc_a;
      bit unc_b;
      bit record_hit;
      logic [9:0] set_b;
      way_increment[w] = m_btb_corrected[w] + m_btb_corrected[w+4];
      unc_a = m_btb_detected[w];
      unc_b = m_btb_detected[w+4];
      set_b = kh_ref_pkg::reference_btb_next_set(m_btb_set, m_btb_half);
      record_hit = r_record_valid[w] &&
          ((unc_a && r_record_set[w] == m_btb_set) || (unc_b && r_record_set[w] == set_b));
      record_write[w] = (unc_a || unc_b) && !record_hit;
      record_new[w] = unc_b ? set_b : m_btb_set;
      if (!r_retired[w]) begin
        if (way_increment[w] > 0 && r_way_limit != 0 &&
            saturate(r_way_count[w] + way_increment[w], 255) >= r_way_limit) begin
          want[w] = 1'b1;
          m_retire_count_seen++;
        end
        if (record_hit) begin
          want[w] = 1'b1;
          m_retire_record_seen++;
        end
        if (u_dut.u_bist.drive.fault_retire && u_dut.u_bist.drive.fault_way[w]) begin
          want[w] = 1'b1;
          m_retire_bist_seen++;
        end
      end
    end
    accept = '0;
    refuse = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (!want[w]) continue;
      if (retired_now < r_retire_limit) begin
        accept[w] = 1'b1;
        retired_now++;
      end else begin
        refuse[w] = 1'b1;
        m_refused_seen++;
      end
    end

    // Entry causes
    cause_bist = u_dut.u_bist.drive.fault_valid && !u_dut.u_bist.drive.fault_retire;
    cause_retire = refuse != '0;
    cause_limit = (m_corrected_total > 0 && r_corrected_limit != 0 &&
                   saturate(r_corrected + m_corrected_total, 65535) >= r_corrected_limit) ||
        (m_detected_total > 0 && r_detected_limit != 0 &&
         saturate(r_detected + m_detected_total, 65535) >= r_detected_limit);
    cause_pin = pin && !m_pin_q;
    cause_request = safe_request;
    any_cause = cause_bist || cause_retire || cause_limit || cause_pin || cause_request;
    if (cause_bist) source = 4'(u_dut.u_bist.drive.fault.array);
    else if (cause_retire) source = 4'd12;
    else if (cause_limit) source = 4'd11;
    else if (cause_pin) source = 4'd14;
    else source = 4'd13;
    bist_refused = u_dut.u_bist.drive.fault_retire && (refuse & u_dut.u_bist.drive.fault_way) != '0;
    hard_fault = m_safe && (cause_bist || bist_refused);
    expect_value("safety_bist_retire_refused", u_dut.u_bist.safety_bist_retire_refused,
                 bist_refused);
    if (bist_refused) m_bist_refused_seen++;

    // Sticky bits set in this cycle
    set_bits = '0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (m_corrected_array[a]) set_bits[4*a+0] = 1'b1;
      if (m_detected_array[a]) set_bits[4*a+1] = 1'b1;
    end
    if (u_dut.u_bist.drive.transient_valid) begin
      set_bits[4*u_dut.u_bist.drive.transient_array+1] = 1'b1;
    end
    if (u_dut.u_bist.drive.late_valid) set_bits[4*15+1] = 1'b1;
    if (accept != '0) set_bits[4*1+2] = 1'b1;
    if (cause_bist) set_bits[4*u_dut.u_bist.drive.fault.array+3] = 1'b1;
    if (cause_retire) set_bits[4*12+3] = 1'b1;
    if (cause_limit) set_bits[4*11+3] = 1'b1;
    if (cause_pin) set_bits[4*14+3] = 1'b1;
    if (cause_request) set_bits[4*13+3] = 1'b1;

    // Events
    event_new = '0;
    for (int unsigned b = 0; b < 64; b++) begin
      if (set_bits[b] && (!r_status[b] || clear_bits[b]) && r_event_enable[b%4]) begin
        event_new[b] = 1'b1;
        if (r_status[b] && clear_bits[b]) m_rearm_seen++;
      end
    end
    event_left = m_event & ~(clear_bits & ~set_bits);
    if (m_fault_valid && fault_ready) m_events_taken++;
    if (m_fault_valid && !fault_ready) m_stall_seen++;
    if (!m_fault_valid || fault_ready) begin
      // The pick reads the queue as it stood, so a pick cleared in this cycle is still presented
      pick = -1;
      for (int s = 3; s >= 0 && pick < 0; s--) begin
        for (int unsigned src = 0; src < 16; src++) begin
          if (m_event[4*src+s]) begin
            pick = 4 * src + s;
            break;
          end
        end
      end
      m_fault_valid = pick >= 0;
      if (pick >= 0) begin
        m_fault_bit = pick;
        event_left[pick] = 1'b0;
      end
    end
    m_event = event_left | event_new;
    m_pending = (r_status & {16{r_pending_enable}}) != '0;

    // Safe state
    entry = any_cause && !m_safe;
    leave = m_safe && m_clean && m_reenable && !pin && !any_cause;
    m_pin_q = pin;
    m_restart = (entry || leave) && !resume.halted;
    m_flush = leave;
    if (entry) begin
      m_entries_seen++;
      m_started = 1'b0;
      m_clean = 1'b0;
      m_reenable = 1'b0;
      m_entry_source = source;
    end else if (m_safe) begin
      if (hard_fault) begin
        m_started = 1'b0;
        m_clean = 1'b0;
      end
      if (u_dut.u_bist.drive.pass_end && m_started && !hard_fault) m_clean = 1'b1;
      if (u_dut.u_bist.drive.pass_start && !m_new_pass) m_started = 1'b1;
      if (leave || any_cause) m_reenable = 1'b0;
      else if (reenable) m_reenable = 1'b1;
    end
    if (leave) m_exits_seen++;
    // The entry record reaches the registers with the new-pass pulse
    if (m_new_pass) begin
      r_source = m_entry_source;
      r_entries = saturate(r_entries + 1, 65535);
    end
    m_new_pass = entry;
    if (entry) m_safe = 1'b1;
    else if (leave) m_safe = 1'b0;

    // Register writes and hardware updates
    if (write_ok) begin
      case (apb_paddr)
        12'h004: begin
          r_predict = apb_pwdata[0];
          r_ucache = apb_pwdata[1];
          r_event_enable = apb_pwdata[11:8];
          r_pending_enable = apb_pwdata[15:12];
        end
        12'h014: r_interval = apb_pwdata[23:0];
        12'h018: r_bist_enable = apb_pwdata[0];
        12'h020: if (apb_pwdata[31]) r_fault_valid = 1'b0;
        12'h030: begin
          r_corrected = apb_pwdata[15:0];
          r_detected = apb_pwdata[31:16];
        end
        12'h034: begin
          r_corrected_limit = apb_pwdata[15:0];
          r_detected_limit = apb_pwdata[31:16];
        end
        12'h038: for (int unsigned w = 0; w < 4; w++) r_way_count[w] = apb_pwdata[8*w+:8];
        12'h03C: r_way_limit = apb_pwdata[7:0];
        12'h040: r_retired = apb_pwdata[3:0];
        12'h044: r_retire_limit = apb_pwdata[2:0];
        12'h048: begin
          if (apb_pwdata[15]) r_record_valid[0] = 1'b0;
          if (apb_pwdata[31]) r_record_valid[1] = 1'b0;
        end
        12'h04C: begin
          if (apb_pwdata[15]) r_record_valid[2] = 1'b0;
          if (apb_pwdata[31]) r_record_valid[3] = 1'b0;
        end
        default: ;
      endcase
    end
    r_status = (r_status & ~clear_bits) | set_bits;
    r_corrected = saturate(r_corrected + m_corrected_total, 65535);
    r_detected = saturate(r_detected + m_detected_total, 65535);
    for (int unsigned w = 0; w < 4; w++) begin
      // One decay every 32,768 cycles after reset, skipped by a way that counts or is written
      if (m_decay_timer == 32767 && way_increment[w] == 0 &&
          !(write_ok && apb_paddr == 12'h038) && r_way_count[w] != 0)
        r_way_count[w] = r_way_count[w] - 1;
      else
        r_way_count[w] = saturate(r_way_count[w] + way_increment[w], 255);
      if (record_write[w]) begin
        r_record_valid[w] = 1'b1;
        r_record_set[w] = record_new[w];
      end
    end
    r_retired |= accept;
    m_decay_timer = (m_decay_timer + 1) % 32768;
    if (u_dut.u_bist.drive.pass_end) r_passes = (r_passes + 1) % 65536;
    if (u_dut.u_bist.drive.transient_valid) r_transients = saturate(r_transients + 1, 65535);
    if (u_dut.u_bist.drive.late_valid) r_late = saturate(r_late + 1, 255);
    if (u_dut.u_bist.drive.fault_valid) begin
      r_fault_valid = 1'b1;
      r_fault = u_dut.u_bist.drive.fault;
    end

    // Counted units of this cycle reach the counts in the next
    m_corrected_total = corrected_total;
    m_detected_total = detected_total;
    m_corrected_array = corrected_array;
    m_detected_array = detected_array;
    m_btb_corrected = btb_corrected;
    m_btb_detected = btb_detected;
    m_btb_set = report[BTB].error.index[9:0];
    m_btb_half = report[BTB].error.index[10];
  endfunction


  function automatic bit row_was_pending(int unsigned a, mrow_t r);
    /*verilator no_inline_task*/
    if (snapshot_prog_valid[a][r.bank] && snapshot_prog_row[a][r.bank] == r.row) return 1'b1;
    for (int i = 0; i < snapshot_queue[a].size(); i++) if (snapshot_queue[a][i] == r) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void take_snapshot();
    /*verilator no_inline_task*/
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      snapshot_queue[a] = m_queue[a];
      snapshot_head[a] = m_queue[a].size() > 0 ? m_queue[a][0] : '{bank: 0, row: 0};
      for (int unsigned b = 0; b < 4; b++) begin
        snapshot_prog_valid[a][b] = m_prog_valid[a][b];
        snapshot_prog_row[a][b] = m_prog_row[a][b];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      take_snapshot();
      model_cycle();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  // Background traffic, each a percentage a cycle
  int unsigned report_rate;
  int unsigned report_pool;
  int unsigned bist_request_rate;
  int unsigned bist_forced_rate;
  int unsigned bist_hold_rate;
  int unsigned ready_rate;
  int unsigned fault_ready_rate;
  int unsigned halted_rate;
  int unsigned pulse_rate;
  int unsigned fatal_rate;
  int unsigned pass_rate;
  int unsigned apb_read_rate;
  int unsigned apb_write_rate;
  int unsigned pin_rate;
  bit          offline_on;
  int unsigned init_cycles;
  int unsigned scrub_latency;

  // Directed inputs of the next cycle
  array_error_t dir_error[ARRAYS];
  bit           dir_error_valid[ARRAYS];
  bit           dir_fault;
  bist_fault_t  dir_fault_value;
  bit           dir_retire;
  retire_mask_t dir_retire_way;
  bit           dir_pass_start;
  bit           dir_pass_end;
  bit           dir_transient;
  array_id_e    dir_transient_array;
  bit           dir_late;
  bit           pin_level;
  bit           dir_halted;
  bit           dir_ready_low;
  bit           dir_offline_valid;
  int unsigned  dir_offline_array;
  maint_offline_t dir_offline;
  bit           dir_slice_valid;
  int unsigned  dir_slice_array;
  maint_offline_t dir_slice;

  // Directed inputs armed for the setup or the access phase of the next APB transaction
  bit           armed_setup_btb;
  logic [9:0]   armed_setup_set;
  logic [7:0]   armed_setup_corrected;
  logic [7:0]   armed_setup_detected;
  bit           armed_after_pass_start;
  bit           armed_access_pin;
  bit           armed_pin_raised;
  bit           armed_access_fault;
  bist_fault_t  armed_access_fault_value;
  bit           armed_access_transient;
  array_id_e    armed_access_transient_array;

  // APB transactions waiting, and the one in its phases
  apb_t        apb_queue[$];
  apb_t        apb_now;
  int unsigned apb_phase;
  int unsigned apb_done;

  // Responses the arrays owe: cycle due and response
  typedef struct {
    int unsigned     due;
    maint_response_t response;
  } due_t;
  due_t responses[ARRAYS][$];

  // Offline slice of the BIST driver
  int unsigned offline_state;
  int unsigned offline_wait;
  int unsigned offline_array;
  bit          offline_registered;
  maint_offline_t offline_slice;

  bit hold_d1;
  bit hold_d2;

  function automatic bit chance(int unsigned percent);
    /*verilator no_inline_task*/
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned banks_of(int unsigned a);
    /*verilator no_inline_task*/
    if (a == 1) return 4;
    if (a == 0 || a == 8) return 1;
    return 2;
  endfunction

  // A random error report of an array from a small pool of rows, so that rows repeat
  function automatic array_error_t random_error(int unsigned a);
    /*verilator no_inline_task*/
    array_error_t e;
    logic [31:0] units;
    e = '0;
    e.valid = 1'b1;
    e.index = 11'($urandom_range(report_pool - 1));
    if (a == 1) e.index = {1'($urandom_range(1)), 10'(4 * $urandom_range(report_pool - 1) + $urandom_range(3))};
    units = $urandom() & units_of(a);
    if (units == '0) units = 32'h1;
    if ($urandom_range(3) == 0) units &= units_of(a) & ($urandom() | 32'h1);
    if (a == 1) begin
      logic [31:0] split;
      split = $urandom();
      e.corrected = units & split;
      e.detected = units & ~split;
    end else begin
      e.detected = units;
    end
    return e;
  endfunction

  // Raise an armed pin a cycle before the setup phase, which holds the transaction back for that
  // cycle, so that the pin leaves the synchronizer in the access phase
  function automatic bit raise_armed_pin();
    /*verilator no_inline_task*/
    if (!armed_access_pin || armed_pin_raised) return 1'b0;
    pin_level = 1'b1;
    armed_pin_raised = 1'b1;
    return 1'b1;
  endfunction

  // Drive the inputs of one cycle at the falling edge
  function automatic void drive_cycle();
    /*verilator no_inline_task*/
    array_maint_t [ARRAYS-1:0] bist_maint;
    bit any_offline;
    bit slice_clear;
    bit forced_transient;
    array_id_e forced_transient_array;

    slice_clear = u_dut.bist_slice_clear;

    // APB: setup phase, then the access phase, one transaction at a time. Armed inputs join the
    // phases of the transaction.
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    case (apb_phase)
      0: begin
        if (apb_queue.size() == 0) random_apb();
        if (apb_queue.size() > 0 && !raise_armed_pin()) begin
          apb_now = apb_queue.pop_front();
          apb_phase = 1;
        end
      end
      1: apb_phase = 2;
      default: begin
        apb_phase = 0;
        apb_done++;
        if (armed_after_pass_start) dir_pass_start = 1'b1;
        armed_after_pass_start = 1'b0;
        if (apb_queue.size() == 0) random_apb();
        if (apb_queue.size() > 0 && !raise_armed_pin()) begin
          apb_now = apb_queue.pop_front();
          apb_phase = 1;
        end
      end
    endcase
    if (apb_phase != 0) begin
      apb_psel = 1'b1;
      apb_penable = apb_phase == 2;
      apb_pwrite = apb_now.write;
      apb_paddr = apb_now.addr;
      apb_pwdata = apb_now.write ? apb_now.data : $urandom();
      apb_pstrb = apb_now.write ? apb_now.strb : 4'h0;
    end
    forced_transient = 1'b0;
    forced_transient_array = ARRAY_UBTB;
    if (apb_phase == 1 && armed_setup_btb) begin
      btb_error(armed_setup_set, armed_setup_corrected, armed_setup_detected);
      armed_setup_btb = 1'b0;
    end
    if (apb_phase == 2) begin
      if (armed_access_fault) begin
        dir_fault = 1'b1;
        dir_fault_value = armed_access_fault_value;
        dir_retire = 1'b0;
      end
      if (armed_access_transient) begin
        forced_transient = 1'b1;
        forced_transient_array = armed_access_transient_array;
      end
      armed_access_pin = 1'b0;
      armed_pin_raised = 1'b0;
      armed_access_fault = 1'b0;
      armed_access_transient = 1'b0;
    end

    // BIST requests: the init sweep, then random idle and forced requests
    bist_maint = '0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      if (cycle < init_cycles && has_queue(a)) begin
        bist_maint[a].request_valid = 1'b1;
        bist_maint[a].request.op = MAINT_INVALIDATE;
        bist_maint[a].request.forced = 1'b1;
        bist_maint[a].request.all_banks = 1'b1;
        bist_maint[a].request.row = 10'(cycle);
      end else if (chance(bist_request_rate)) begin
        bist_maint[a].request_valid = 1'b1;
        bist_maint[a].request.op = chance(50) ? MAINT_READ : MAINT_WRITE;
        bist_maint[a].request.background = 1'($urandom());
        bist_maint[a].request.bank = 2'($urandom_range(banks_of(a) - 1));
        bist_maint[a].request.row = 10'($urandom_range(255));
        if (chance(bist_forced_rate)) begin
          bist_maint[a].request.forced = 1'b1;
        end
      end
    end
    u_dut.u_bist.drive.init_done = cycle >= init_cycles;

    // Offline slices: show the slice, wait for the clear, then take the rows for a while
    case (offline_state)
      0: begin
        if (offline_on && offline_wait == 0) begin
          offline_array = chance(75) ? $urandom_range(ITC, BTB) : $urandom_range(ARRAYS - 1);
          offline_slice.valid = 1'b1;
          offline_slice.bank = 2'($urandom_range(banks_of(offline_array) - 1));
          offline_slice.slice = offline_array == 2 ? 4'($urandom_range(15)) :
              offline_array == 1 ? 4'($urandom_range(3)) : 4'($urandom_range(1));
          offline_registered = chance(50);
          offline_state = 1;
        end else if (offline_wait > 0) begin
          offline_wait--;
        end
      end
      1: begin
        if (slice_clear && u_dut.u_bist.drive.slice_valid &&
            u_dut.u_bist.drive.slice_array == array_id_e'(offline_array) &&
            u_dut.u_bist.drive.slice == offline_slice) begin
          offline_state = offline_registered ? 2 : 3;
          offline_wait = $urandom_range(30, 5);
        end
      end
      2: offline_state = 3;
      3: begin
        if (offline_wait > 0) offline_wait--;
        else begin
          offline_state = 0;
          offline_wait = $urandom_range(40, 5);
        end
      end
      default: offline_state = 0;
    endcase
    u_dut.u_bist.drive.slice_valid = 1'b0;
    if (offline_state == 1 || offline_state == 2) begin
      u_dut.u_bist.drive.slice_valid = 1'b1;
      u_dut.u_bist.drive.slice_array = array_id_e'(offline_array);
      u_dut.u_bist.drive.slice = offline_slice;
    end
    if (dir_slice_valid) begin
      u_dut.u_bist.drive.slice_valid = 1'b1;
      u_dut.u_bist.drive.slice_array = array_id_e'(dir_slice_array);
      u_dut.u_bist.drive.slice = dir_slice;
    end
    any_offline = 1'b0;
    if (offline_state == 3) begin
      bist_maint[offline_array].offline = offline_slice;
      any_offline = 1'b1;
    end
    if (dir_offline_valid) begin
      bist_maint[dir_offline_array].offline = dir_offline;
      any_offline = 1'b1;
    end
    // A forced request of the prediction pipeline comes with the hold
    u_dut.u_bist.drive.hold_p0 = chance(bist_hold_rate);
    for (int unsigned a = 0; a < BPU_ARRAYS; a++) begin
      if (bist_maint[a].request_valid && bist_maint[a].request.forced &&
          u_dut.u_bist.drive.init_done) begin
        u_dut.u_bist.drive.hold_p0 = 1'b1;
      end
    end
    u_dut.u_bist.drive_maint = bist_maint;
    u_dut.u_bist.drive.running = any_offline;

    // BIST pulses
    u_dut.u_bist.drive.transient_valid = dir_transient || forced_transient || chance(pulse_rate);
    u_dut.u_bist.drive.transient_array = forced_transient ? forced_transient_array :
        dir_transient ? dir_transient_array : array_id_e'($urandom_range(ARRAYS - 1));
    u_dut.u_bist.drive.late_valid = dir_late || chance(pulse_rate);
    u_dut.u_bist.drive.pass_start = dir_pass_start || chance(pass_rate);
    u_dut.u_bist.drive.pass_end = dir_pass_end || chance(pass_rate);
    u_dut.u_bist.drive.slice_index = chance(5) ? 7'($urandom_range(SLICES - 1)) :
        u_dut.u_bist.drive.slice_index;
    u_dut.u_bist.drive.rerun = chance(5) ? 1'($urandom()) : u_dut.u_bist.drive.rerun;
    u_dut.u_bist.drive.fault_valid = 1'b0;
    u_dut.u_bist.drive.fault_retire = 1'b0;
    u_dut.u_bist.drive.fault_way = '0;
    if (dir_fault) begin
      u_dut.u_bist.drive.fault_valid = 1'b1;
      u_dut.u_bist.drive.fault = dir_fault_value;
      u_dut.u_bist.drive.fault_retire = dir_retire;
      u_dut.u_bist.drive.fault_way = dir_retire_way;
    end else if (chance(fatal_rate)) begin
      u_dut.u_bist.drive.fault_valid = 1'b1;
      u_dut.u_bist.drive.fault = $urandom();
      u_dut.u_bist.drive.fault.array = array_id_e'($urandom_range(ARRAYS - 1));
      if (chance(70)) begin
        u_dut.u_bist.drive.fault.array = ARRAY_BTB;
        u_dut.u_bist.drive.fault_retire = 1'b1;
        u_dut.u_bist.drive.fault_way = retire_mask_t'(1 << $urandom_range(3));
      end
    end

    // Array reports: lookups launched while P0 did not hold, two cycles back
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      report_drive[a].error = '0;
      if (dir_error_valid[a]) begin
        report_drive[a].error = dir_error[a];
      end else if ((a >= BPU_ARRAYS || !hold_d2) && chance(report_rate)) begin
        report_drive[a].error = random_error(a);
      end
      report_drive[a].offline_ready = maint[a].offline.valid;
      ready_random[a] = !dir_ready_low && chance(ready_rate);
      report_drive[a].response_valid = 1'b0;
      report_drive[a].response = '0;
      if (responses[a].size() > 0 && responses[a][0].due == cycle) begin
        report_drive[a].response_valid = 1'b1;
        report_drive[a].response = responses[a][0].response;
        void'(responses[a].pop_front());
      end
      dir_error_valid[a] = 1'b0;
    end
    dir_fault = 1'b0;
    dir_retire = 1'b0;
    dir_pass_start = 1'b0;
    dir_pass_end = 1'b0;
    dir_transient = 1'b0;
    dir_late = 1'b0;

    // Safety manager, delivery and the pin
    fault_ready = chance(fault_ready_rate);
    resume = '0;
    resume.halted = dir_halted || chance(halted_rate);
    resume.pc = 40'h80_0000_1000;
    if (chance(pin_rate)) pin_level = !pin_level;
    pin_async = pin_level;
    pin = pin_stages[1];
    pin_stages = {pin_stages[0], pin_level};

  endfunction

  // Random register traffic
  function automatic void random_apb();
    /*verilator no_inline_task*/
    apb_t t;
    if (chance(apb_read_rate)) begin
      t.write = 1'b0;
      t.addr = chance(95) ? 12'(4 * $urandom_range(21)) : 12'($urandom_range(4095));
      t.data = '0;
      t.strb = '0;
      apb_queue.push_back(t);
    end else if (chance(apb_write_rate)) begin
      t.write = 1'b1;
      t.strb = chance(95) ? 4'hF : 4'($urandom());
      t.data = $urandom();
      case ($urandom_range(11))
        0: begin
          t.addr = 12'h028;
          t.data = $urandom() & $urandom();
        end
        1: begin
          t.addr = 12'h02C;
          t.data = $urandom() & $urandom();
        end
        2: begin
          t.addr = 12'h030;
          t.data = {16'($urandom_range(50)), 16'($urandom_range(50))};
        end
        3: begin
          t.addr = 12'h038;
          t.data = $urandom() & 32'h0707_0707;
        end
        4: begin
          t.addr = 12'h040;
          t.data = $urandom() & $urandom() & 32'hF;
        end
        5: t.addr = chance(50) ? 12'h048 : 12'h04C;
        6: t.addr = 12'h020;
        7: begin
          t.addr = 12'h00C;
          t.data = chance(10) ? 32'h1 : 32'h2;
        end
        8: begin
          t.addr = 12'h004;
          t.data = {16'b0, 4'($urandom()), 4'($urandom() | 32'h8), 6'b0, 1'b1,
                    1'(chance(80))};
        end
        9: begin
          t.addr = 12'h03C;
          t.data = $urandom_range(8, 2);
        end
        10: t.addr = 12'(4 * $urandom_range(21));
        default: t.addr = 12'h044;
      endcase
      apb_queue.push_back(t);
    end
  endfunction

  function automatic bit response_due(int unsigned a, int unsigned due);
    /*verilator no_inline_task*/
    foreach (responses[a][i]) if (responses[a][i].due == due) return 1'b1;
    return 1'b0;
  endfunction

  // Record the requests that the arrays took, and the hold history. The history is cleared here in
  // reset and not by reset_unit, because Verilator refuses blocking and nonblocking assignments to
  // one variable once reset_unit is compiled out of line.
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_d2 <= 1'b0;
      hold_d1 <= 1'b0;
    end else begin
      hold_d2 <= hold_d1;
      hold_d1 <= bpu_hold;
      for (int unsigned a = 0; a < ARRAYS; a++) begin
        if (maint[a].request_valid && report[a].request_ready &&
            maint[a].request.op inside {MAINT_SCRUB, MAINT_READ}) begin
          due_t d;
          int unsigned due;
          d.response = '0;
          d.response.op = maint[a].request.op;
          d.response.bank = maint[a].request.bank;
          d.response.row = maint[a].request.row;
          if (maint[a].request.op == MAINT_READ) due = cycle + MAINT_READ_LATENCY;
          else if (scrub_latency != 0) due = cycle + scrub_latency;
          else due = cycle + $urandom_range(MAINT_SCRUB_LATENCY_MAX, 1);
          if (maint[a].request.op == MAINT_READ) begin
            d.response.mismatch = 1'($urandom());
          end
          // One response a cycle. A scrub whose cycle is taken moves to another free cycle within
          // MAINT_SCRUB_LATENCY_MAX, and anything left moves to the next free cycle.
          if (maint[a].request.op == MAINT_SCRUB && response_due(a, due)) begin
            for (int unsigned offset = 1; offset < MAINT_SCRUB_LATENCY_MAX; offset++) begin
              int unsigned slot;
              slot = cycle + 1 + (due - cycle - 1 + offset) % MAINT_SCRUB_LATENCY_MAX;
              if (!response_due(a, slot)) begin
                due = slot;
                break;
              end
            end
          end
          while (response_due(a, due)) due++;
          d.due = due;
          responses[a].push_back(d);
          responses[a].sort() with (item.due);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------------

  // Wait for the rising edge, where the outputs of the cycle are settled
  task automatic at_edge();
    /*verilator no_inline_task*/
    @(posedge clk);
  endtask

  task automatic step(int unsigned cycles = 1);
    /*verilator no_inline_task*/
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      drive_cycle();
    end
  endtask

  // Quiet traffic: only what a phase asks for
  function automatic void quiet();
    /*verilator no_inline_task*/
    report_rate = 0;
    report_pool = 8;
    bist_request_rate = 0;
    bist_forced_rate = 0;
    bist_hold_rate = 0;
    ready_rate = 100;
    fault_ready_rate = 100;
    halted_rate = 0;
    pulse_rate = 0;
    fatal_rate = 0;
    pass_rate = 0;
    apb_read_rate = 0;
    apb_write_rate = 0;
    pin_rate = 0;
    offline_on = 1'b0;
    init_cycles = 8;
    scrub_latency = 0;
  endfunction

  task automatic reset_unit();
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    pin_async = 1'b0;
    pin = 1'b0;
    pin_stages = '0;
    pin_level = 1'b0;
    fault_ready = 1'b1;
    resume = '0;
    report_drive = '0;
    ready_random = '1;
    u_dut.u_bist.drive = '0;
    u_dut.u_bist.drive_maint = '0;
    apb_queue.delete();
    apb_phase = 0;
    offline_state = 0;
    offline_wait = 10;
    dir_halted = 1'b0;
    dir_ready_low = 1'b0;
    for (int unsigned a = 0; a < ARRAYS; a++) begin
      responses[a].delete();
      dir_error_valid[a] = 1'b0;
    end
    model_reset();
    repeat (3) @(negedge clk);
    cycle = 0;
    rst_n = 1'b1;
    step(init_cycles + 2);
  endtask

  // Wait for the APB transactions queued so far
  task automatic apb_wait();
    /*verilator no_inline_task*/
    int unsigned target;
    target = apb_done + apb_queue.size() + (apb_phase != 0 ? 1 : 0);
    while (apb_done < target) step();
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    /*verilator no_inline_task*/
    apb_t t;
    t.write = 1'b1;
    t.addr = addr;
    t.data = data;
    t.strb = 4'hF;
    apb_queue.push_back(t);
    apb_wait();
  endtask

  task automatic apb_read(logic [11:0] addr);
    /*verilator no_inline_task*/
    apb_t t;
    t.write = 1'b0;
    t.addr = addr;
    t.data = '0;
    t.strb = '0;
    apb_queue.push_back(t);
    apb_wait();
  endtask

  // Read every register once; the model checks the data
  task automatic read_all();
    /*verilator no_inline_task*/
    for (int unsigned r = 0; r < 22; r++) apb_read(12'(4 * r));
  endtask

  // BTB report of corrected or uncorrectable ways of a set, for the next cycle
  function automatic void btb_error(logic [9:0] set, logic [7:0] corrected, logic [7:0] detected);
    /*verilator no_inline_task*/
    dir_error_valid[BTB] = 1'b1;
    dir_error[BTB] = '0;
    dir_error[BTB].valid = 1'b1;
    dir_error[BTB].index = 11'(set);
    dir_error[BTB].corrected = 32'(corrected);
    dir_error[BTB].detected = 32'(detected);
  endfunction

  function automatic void array_error(int unsigned a, logic [10:0] index, logic [31:0] detected);
    /*verilator no_inline_task*/
    dir_error_valid[a] = 1'b1;
    dir_error[a] = '0;
    dir_error[a].valid = 1'b1;
    dir_error[a].index = index;
    dir_error[a].detected = detected;
  endfunction

  // Wait until every scrub queue is empty and no scrub is in progress
  task automatic drain();
    /*verilator no_inline_task*/
    bit busy;
    int unsigned limit;
    limit = 0;
    do begin
      step();
      busy = 1'b0;
      for (int unsigned a = BTB; a <= ITC; a++) begin
        if (m_queue[a].size() > 0) busy = 1'b1;
        for (int unsigned b = 0; b < 4; b++) if (m_prog_valid[a][b]) busy = 1'b1;
      end
      limit++;
    end while (busy && limit < 200);
    if (busy) report_error("scrub queues did not drain");
    step(2);
  endtask

  function automatic void expect_model(string name, int unsigned got, int unsigned want);
    /*verilator no_inline_task*/
    checks++;
    if (got != want) report_error($sformatf("%s: %0d, expected %0d", name, got, want));
  endfunction

  // Leave safe state: a pass that starts after the entry and ends clean, a re-enable, pin low
  task automatic leave_safe_state();
    /*verilator no_inline_task*/
    pin_level = 1'b0;
    step(2);
    dir_pass_start = 1'b1;
    step(3);
    dir_pass_end = 1'b1;
    step();
    apb_write(REG_SAFE_CONTROL, 32'h2);
    step(3);
    expect_model("safe state after the exit", m_safe, 0);
  endtask

  // Scrub queues: counting, dedup, two BTB rows a cycle, the hold levels
  task automatic phase_scrub();
    /*verilator no_inline_task*/
    $display("phase scrub: counting, dedup, two rows a cycle, hold levels");
    quiet();
    reset_unit();
    // Set 8, way 1 corrected: row 2 of bank 0 queued and counted
    dir_ready_low = 1'b1;
    btb_error(10'd8, 8'h02, 8'h00);
    step();
    step();
    expect_model("BTB queue after one report", m_queue[BTB].size(), 1);
    at_edge();
    expect_value("hold with a BTB scrub queued", bpu_hold, 1'b1);
    // The same set again, and set 7 whose set B is set 8: only set 7's ways count
    btb_error(10'd8, 8'h04, 8'h00);
    step();
    btb_error(10'd7, 8'h11, 8'h20);
    step();
    step();
    expect_model("BTB queue after the repeats", m_queue[BTB].size(), 2);
    dir_ready_low = 1'b0;
    drain();
    expect_model("corrected count", r_corrected, 2);
    expect_model("way 0 count", r_way_count[0], 1);
    expect_model("way 1 count", r_way_count[1], 1);
    // After the scrub the row counts again; two sets a cycle in different banks
    btb_error(10'd8, 8'h22, 8'h00);
    step();
    drain();
    expect_model("corrected count after the scrub", r_corrected, 4);
    expect_model("way 1 count after the scrub", r_way_count[1], 3);
    // Bimodal rows: two rows queued reach the hold level
    dir_ready_low = 1'b1;
    array_error(2, 11'd5, 32'h3);
    step();
    array_error(2, 11'd6, 32'h1);
    step();
    array_error(2, 11'd5, 32'h1);
    step();
    expect_model("bimodal queue", m_queue[2].size(), 2);
    at_edge();
    expect_value("hold at the hold level", bpu_hold, 1'b1);
    dir_ready_low = 1'b0;
    drain();
    at_edge();
    expect_value("hold after the drain", bpu_hold, 1'b0);
    expect_model("detected count", r_detected, 3);
    // Every queued array at once, and the flop and micro-op cache arrays without a queue
    for (int unsigned a = 0; a < ARRAYS; a++) array_error(a, 11'(2 * a + 1), units_of(a));
    dir_error[BTB].corrected = 32'h0F;
    dir_error[BTB].detected = 32'hF0;
    step();
    drain();
    expect_model("detected count with every array", r_detected, 3 + 32 + 4 + 2 * 5 + 1 + 32 + 16 + 16);
    expect_model("corrected count with every array", r_corrected, 8);
    read_all();
  endtask

  // Offline rows: the slice waits for the clear, queued and in-progress scrubs of offline rows go
  task automatic phase_offline();
    /*verilator no_inline_task*/
    $display("phase offline: slice clear, dropped scrubs");
    quiet();
    reset_unit();
    // Tagged table 1, row index 4: bank 0, row 2, slice 0
    dir_ready_low = 1'b1;
    array_error(3, 11'd4, 32'h1);
    step();
    dir_slice_valid = 1'b1;
    dir_slice_array = 3;
    dir_slice = '{valid: 1'b1, bank: 2'd0, slice: 4'd0};
    step();
    at_edge();
    expect_value("slice clear with a queued row", u_dut.bist_slice_clear, 1'b0);
    dir_slice = '{valid: 1'b1, bank: 2'd1, slice: 4'd0};
    step();
    at_edge();
    expect_value("slice clear for another bank", u_dut.bist_slice_clear, 1'b1);
    // The rows go offline: the queued row is dropped, and a report of an offline row counts but
    // is not queued
    dir_slice_valid = 1'b0;
    dir_offline_valid = 1'b1;
    dir_offline_array = 3;
    dir_offline = '{valid: 1'b1, bank: 2'd0, slice: 4'd0};
    array_error(3, 11'd6, 32'h2);
    step();
    step();
    expect_model("tagged queue with its rows offline", m_queue[3].size(), 0);
    dir_offline_valid = 1'b0;
    // A scrub in progress whose row goes offline. The array answers at the latest cycle allowed,
    // after the queue has forgotten the scrub.
    dir_ready_low = 1'b0;
    scrub_latency = MAINT_SCRUB_LATENCY_MAX;
    array_error(4, 11'd130, 32'h1);
    step();
    step();
    ready_rate = 0;
    dir_offline_valid = 1'b1;
    dir_offline_array = 4;
    dir_offline = '{valid: 1'b1, bank: 2'd0, slice: 4'd1};
    step(3);
    dir_offline_valid = 1'b0;
    ready_rate = 100;
    scrub_latency = 0;
    drain();
    expect_model("detected count", r_detected, 3);
    // The slice waits while the scrub is in progress
    dir_ready_low = 1'b0;
    array_error(7, 11'd9, 32'h1);
    step();
    dir_slice_valid = 1'b1;
    dir_slice_array = 7;
    dir_slice = '{valid: 1'b1, bank: 2'd1, slice: 4'd0};
    step(8);
    dir_slice_valid = 1'b0;
    // Random slices beside random reports
    report_rate = 20;
    offline_on = 1'b1;
    step(3000);
    report_rate = 0;
    offline_on = 1'b0;
    step(60);
    drain();
    expect_model("offline drops seen", m_offline_drop_seen > 0, 1);
    read_all();
  endtask

  // Events: order, handshake, sticky bits against W1C writes
  task automatic phase_events();
    /*verilator no_inline_task*/
    $display("phase events: order, handshake, W1C");
    quiet();
    reset_unit();
    fault_ready_rate = 0;
    // Several pairs in one cycle and the next
    dir_transient = 1'b1;
    dir_transient_array = ARRAY_TAGGED_2;
    dir_late = 1'b1;
    btb_error(10'd40, 8'h01, 8'h02);
    array_error(9, 11'd0, 32'h1);
    step();
    array_error(0, 11'd0, 32'h4);
    step(4);
    at_edge();
    expect_value("event waits", fault_valid, 1'b1);
    // Software clears an unsent event: it is dropped
    apb_write(REG_ERROR_STATUS_1, 32'h1 << (4 * 15 + 1 - 32));
    fault_ready_rate = 100;
    step(10);
    expect_model("events taken", m_events_taken, 5);
    // A bit set again in the cycle that software clears it: queued again
    fault_ready_rate = 0;
    armed_access_transient = 1'b1;
    armed_access_transient_array = ARRAY_TAGGED_2;
    apb_write(REG_ERROR_STATUS_0, 32'h1 << (4 * 4 + 1));
    step(2);
    expect_model("event queued again", m_rearm_seen, 1);
    // Severity enables: detected events off
    apb_write(REG_CONTROL, 32'h0000_ED03);
    array_error(10, 11'd3, 32'h3);
    step(3);
    fault_ready_rate = 40;
    step(40);
    fault_ready_rate = 100;
    step(10);
    at_edge();
    expect_value("no event left", fault_valid, 1'b0);
    expect_model("events taken", m_events_taken, 6);
    expect_model("detected sticky without an event", r_status[4*10+1], 1);
    // The pending level follows the sticky bits of its severities
    apb_write(REG_CONTROL, 32'h0000_1F03);
    step(3);
    apb_write(REG_ERROR_STATUS_0, 32'hFFFF_FFFF);
    apb_write(REG_ERROR_STATUS_1, 32'hFFFF_FFFF);
    step(3);
    at_edge();
    expect_value("pending after the clears", fault_pending, 1'b0);
    read_all();
  endtask

  // Retirement by count, by a repeated uncorrectable set, by BIST, and the limit
  task automatic phase_retire();
    /*verilator no_inline_task*/
    $display("phase retire: way count, uncorrectable record, BIST, retire limit");
    quiet();
    reset_unit();
    apb_write(REG_WAY_LIMIT, 32'd3);
    // Way 2 corrected at three sets: the third reaches the limit
    btb_error(10'd16, 8'h04, 8'h00);
    step();
    drain();
    btb_error(10'd20, 8'h04, 8'h00);
    step();
    drain();
    expect_model("way 2 before the limit", r_retired, 4'b0000);
    btb_error(10'd24, 8'h04, 8'h00);
    step();
    drain();
    expect_model("way 2 retired by count", r_retired, 4'b0100);
    expect_model("retired sticky", r_status[4*1+2], 1);
    // Way 1 uncorrectable twice at set 40, with another set between
    btb_error(10'd40, 8'h00, 8'h02);
    step();
    drain();
    btb_error(10'd44, 8'h00, 8'h02);
    step();
    drain();
    expect_model("way 1 record", r_record_set[1], 44);
    btb_error(10'd40, 8'h00, 8'h02);
    step();
    drain();
    expect_model("way 1 not retired at another set", r_retired, 4'b0100);
    btb_error(10'd40, 8'h00, 8'h02);
    step();
    drain();
    expect_model("way 1 retired by its record", r_retired, 4'b0110);
    expect_model("no safe state yet", m_safe, 0);
    // Way 0 uncorrectable at set B, then at the same set as set A: refused at the limit
    btb_error(10'd49, 8'h00, 8'h10);
    step();
    drain();
    expect_model("way 0 record from set B", r_record_set[0], 50);
    btb_error(10'd50, 8'h00, 8'h01);
    step();
    drain();
    expect_model("retirement refused", r_retired, 4'b0110);
    expect_model("safe state at the retire limit", m_safe, 1);
    expect_model("source of the retire limit", m_entry_source, 12);
    read_all();
    leave_safe_state();
    // Software brings way 1 back; BIST retires way 3
    apb_write(REG_RETIRE, 32'b0100);
    dir_fault = 1'b1;
    dir_fault_value = '{array: ARRAY_BTB, bank: 2'd3, row: 10'd17, bit_index: 10'd200};
    dir_retire = 1'b1;
    dir_retire_way = 4'b1000;
    step();
    step(2);
    expect_model("way 3 retired by BIST", r_retired, 4'b1100);
    expect_model("no safe state for a BIST retirement", m_safe, 0);
    // A BIST retirement of way 0 at the limit: BIST is told of the refusal
    begin
      int unsigned refused;
      refused = m_bist_refused_seen;
      dir_fault = 1'b1;
      dir_fault_value = '{array: ARRAY_BTB, bank: 2'd1, row: 10'd74, bit_index: 10'd12};
      dir_retire = 1'b1;
      dir_retire_way = 4'b0001;
      step();
      step(2);
      expect_model("BIST retirement refused", m_bist_refused_seen, refused + 1);
      expect_model("way 0 not retired", r_retired, 4'b1100);
      expect_model("safe state at the retire limit for BIST", m_safe, 1);
      expect_model("source of the BIST retire limit", m_entry_source, 12);
      // Refused again in safe state: a hard fault, so the clean pass is voided
      dir_pass_start = 1'b1;
      step(3);
      expect_model("pass started in safe state", m_started, 1);
      dir_fault = 1'b1;
      dir_retire = 1'b1;
      step();
      step(2);
      expect_model("BIST retirement refused in safe state", m_bist_refused_seen, refused + 2);
      expect_model("refusal voids the pass", m_started, 0);
      read_all();
      leave_safe_state();
    end
    // Software retires every way regardless of the limit
    apb_write(REG_RETIRE, 32'b1111);
    step(2);
    at_edge();
    expect_value("retired ways out", retired_ways, 4'b1111);
    read_all();
  endtask

  // Fire a combination of entry causes in one cycle and check the source recorded
  task automatic fire_causes(bit bist, bit retire, bit limit, bit pin_cause, bit request,
                             int unsigned want_source);
    /*verilator no_inline_task*/
    int unsigned entries;
    entries = m_entries_seen;
    // Retirement refused and error limit from a BTB report in the cycle before the access
    apb_write(REG_WAY_LIMIT, retire ? 32'd1 : 32'd0);
    apb_write(REG_RETIRE_LIMIT, 32'd0);
    apb_write(REG_ERROR_LIMIT, limit ? {16'd0, 16'(r_corrected + 1)} : 32'd0);
    step(2);
    if (retire || limit) begin
      armed_setup_btb = 1'b1;
      armed_setup_set = 10'($urandom_range(255) * 4);
      armed_setup_corrected = 8'h01;
      armed_setup_detected = 8'h00;
    end
    armed_access_pin = pin_cause;
    armed_access_fault = bist;
    armed_access_fault_value = '{array: ARRAY_ITC, bank: 2'd1, row: 10'd5, bit_index: 10'd7};
    // A write to SAFE_CONTROL requests, or a write to BIST_CONTROL carries the timing only
    apb_write(request ? REG_SAFE_CONTROL : REG_BIST_CONTROL, 32'h1);
    step(3);
    expect_model($sformatf("entries after causes %b", {bist, retire, limit, pin_cause, request}),
                 m_entries_seen, entries + 1);
    expect_model($sformatf("source after causes %b", {bist, retire, limit, pin_cause, request}),
                 m_entry_source, want_source);
    expect_model("sticky of the causes", {r_status[4*7+3], r_status[4*12+3], r_status[4*11+3],
                                          r_status[4*14+3], r_status[4*13+3]},
                 {bist, retire, limit, pin_cause, request});
    apb_read(REG_SAFE_STATUS);
    apb_write(REG_ERROR_STATUS_0, 32'hFFFF_FFFF);
    apb_write(REG_ERROR_STATUS_1, 32'hFFFF_FFFF);
    apb_write(REG_ERROR_LIMIT, 32'd0);
    apb_write(REG_WAY_LIMIT, 32'd0);
    apb_write(REG_RETIRE, 32'd0);
    drain();
    leave_safe_state();
  endtask

  // Every entry cause and the priority of the source recorded
  task automatic phase_causes();
    /*verilator no_inline_task*/
    $display("phase causes: every cause, priority of the recorded source");
    quiet();
    reset_unit();
    for (int unsigned mask = 1; mask < 32; mask++) begin
      bit bist;
      bit retire;
      bit limit;
      bit pin_cause;
      bit request;
      int unsigned want;
      {bist, retire, limit, pin_cause, request} = 5'(mask);
      want = bist ? 7 : retire ? 12 : limit ? 11 : pin_cause ? 14 : 13;
      fire_causes(bist, retire, limit, pin_cause, request, want);
    end
    // A detected limit alone
    apb_write(REG_ERROR_LIMIT, {16'(r_detected + 2), 16'd0});
    array_error(2, 11'd9, 32'h3);
    step(3);
    expect_model("source of the detected limit", m_entry_source, 11);
    // A cause in safe state records its sticky bit and changes nothing else
    begin
      int unsigned entries;
      entries = m_entries_seen;
      apb_write(REG_ERROR_STATUS_1, 32'hFFFF_FFFF);
      apb_write(REG_SAFE_CONTROL, 32'h1);
      step(2);
      expect_model("no second entry", m_entries_seen, entries);
      expect_model("request sticky in safe state", r_status[4*13+3], 1);
    end
    apb_write(REG_ERROR_LIMIT, 32'd0);
    leave_safe_state();
    read_all();
  endtask

  // Exit: a clean pass after the entry, a re-enable since the entry, the pin low
  task automatic phase_exit();
    /*verilator no_inline_task*/
    $display("phase exit: clean pass, re-enable, pin, flush, halted delivery");
    quiet();
    reset_unit();
    // A re-enable before the entry does not count
    apb_write(REG_SAFE_CONTROL, 32'h2);
    // A pass start in the new-pass cycle does not count
    armed_after_pass_start = 1'b1;
    apb_write(REG_SAFE_CONTROL, 32'h1);
    step();
    expect_model("safe state", m_safe, 1);
    step(2);
    dir_pass_end = 1'b1;
    step(3);
    expect_model("no clean pass from a pass that began at the entry", m_clean, 0);
    apb_write(REG_SAFE_CONTROL, 32'h2);
    step(5);
    expect_model("still in safe state without a clean pass", m_safe, 1);
    // A clean pass, then a hard fault voids it and the permission. The pin rises two cycles early
    // so that it leaves the synchronizer in the cycle after the pass end.
    dir_pass_start = 1'b1;
    step(3);
    pin_level = 1'b1;
    step();
    dir_pass_end = 1'b1;
    step();
    step(2);
    expect_model("clean pass", m_clean, 1);
    expect_model("held by the pin", m_safe, 1);
    dir_fault = 1'b1;
    dir_fault_value = '{array: ARRAY_BIMODAL, bank: 2'd1, row: 10'd99, bit_index: 10'd3};
    step();
    step();
    expect_model("hard fault voids the pass", m_clean, 0);
    expect_model("hard fault clears the permission", m_reenable, 0);
    expect_model("source unchanged in safe state", m_entry_source, 13);
    // Clean pass and re-enable, then the pin falls: exit with the flush
    dir_pass_start = 1'b1;
    step(2);
    dir_pass_end = 1'b1;
    step();
    apb_write(REG_SAFE_CONTROL, 32'h2);
    step(3);
    expect_model("held by the pin with permission", m_safe, 1);
    pin_level = 1'b0;
    step(5);
    expect_model("left safe state", m_safe, 0);
    expect_model("exits", m_exits_seen, 1);
    // Entry and exit while delivery is halted: the modes change without a restart
    dir_halted = 1'b1;
    apb_write(REG_SAFE_CONTROL, 32'h1);
    step(2);
    leave_safe_state();
    dir_halted = 1'b0;
    // Prediction and cache enables follow CONTROL out of safe state
    apb_write(REG_CONTROL, 32'h0000_EF02);
    step(2);
    apb_write(REG_CONTROL, 32'h0000_EF01);
    step(2);
    read_all();
  endtask

  // Everything at once
  task automatic phase_decay();
    /*verilator no_inline_task*/
    $display("phase decay: way counts lose one every 32,768 cycles");
    quiet();
    reset_unit();
    apb_write(REG_WAY_COUNT, 32'h0302_0100);
    step(32768);
    apb_read(REG_WAY_COUNT);
    for (int unsigned w = 0; w < 4; w++)
      expect_model($sformatf("way %0d count after one decay", w), r_way_count[w], w == 0 ? 0 : w - 1);
  endtask

  task automatic phase_random(int unsigned cycles, int unsigned seed);
    /*verilator no_inline_task*/
    $display("phase random: %0d cycles, seed %0d", cycles, seed);
    void'($urandom(seed));
    quiet();
    init_cycles = 40;
    reset_unit();
    report_rate = 6;
    report_pool = 24;
    bist_request_rate = 25;
    bist_forced_rate = 10;
    bist_hold_rate = 2;
    ready_rate = 70;
    fault_ready_rate = 60;
    halted_rate = 20;
    pulse_rate = 1;
    fatal_rate = 1;
    pass_rate = 2;
    apb_read_rate = 40;
    apb_write_rate = 30;
    pin_rate = 0;
    offline_on = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      if (c % 2000 == 1000) pin_level = 1'b1;
      if (c % 2000 == 1100) pin_level = 1'b0;
      step();
    end
    report_rate = 0;
    offline_on = 1'b0;
    step(100);
    read_all();
  endtask

  initial begin
    int unsigned phase_errors;
    void'($urandom(SEED));
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 1'b0;
    armed_setup_btb = 1'b0;
    armed_after_pass_start = 1'b0;
    armed_access_pin = 1'b0;
    armed_pin_raised = 1'b0;
    armed_access_fault = 1'b0;
    armed_access_transient = 1'b0;
    dir_offline_valid = 1'b0;
    dir_slice_valid = 1'b0;
    dir_fault = 1'b0;
    dir_retire = 1'b0;
    dir_pass_start = 1'b0;
    dir_pass_end = 1'b0;
    dir_transient = 1'b0;
    dir_late = 1'b0;
    m_entries_seen = 0;
    m_exits_seen = 0;
    m_retire_count_seen = 0;
    m_retire_record_seen = 0;
    m_retire_bist_seen = 0;
    m_refused_seen = 0;
    m_bist_refused_seen = 0;
    m_dedup_seen = 0;
    m_two_rows_seen = 0;
    m_offline_drop_seen = 0;
    m_events_taken = 0;
    m_stall_seen = 0;
    m_rearm_seen = 0;
    apb_done = 0;

    phase_scrub();
    phase_offline();
    m_events_taken = 0;
    m_rearm_seen = 0;
    phase_events();
    phase_retire();
    phase_causes();
    m_exits_seen = 0;
    phase_exit();
    phase_decay();
    phase_random(20000, 11);
    phase_random(20000, 22);
    phase_random(20000, 33);

    $display("seen: %0d entries, %0d exits, %0d dedups, %0d two-row reports, %0d offline drops",
             m_entries_seen, m_exits_seen, m_dedup_seen, m_two_rows_seen, m_offline_drop_seen);
    $display("seen: retirements by count %0d, by record %0d, by BIST %0d, refused %0d (BIST %0d)",
             m_retire_count_seen, m_retire_record_seen, m_retire_bist_seen, m_refused_seen,
             m_bist_refused_seen);
    $display("seen: %0d events taken, %0d stalled cycles, %0d events queued again",
             m_events_taken, m_stall_seen, m_rearm_seen);
    $display("result: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
