// Register block unit testbench

module tb;
  import kh_pkg::*;
  import kh_safety_pkg::*;

  localparam string TABLE_PATH = "rtl/regs/kh_regs.csv";
  localparam int unsigned REPORT_LIMIT = 20;
  localparam int unsigned RANDOM_ACCESSES = 6000;
  localparam int unsigned SATURATE_CYCLES = 65_600;
  localparam int unsigned COUNT_MAX = 16'hFFFF;

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // One field of the register table
  typedef struct {
    string       register;
    int unsigned offset;
    string       name;
    int unsigned msb;
    int unsigned lsb;
    string       access;
    word_t       reset;
  } field_t;

  // Inputs of one cycle
  typedef struct packed {
    logic         psel;
    logic         penable;
    logic         pwrite;
    logic [11:0]  paddr;
    word_t        pwdata;
    logic [3:0]   pstrb;
    regs_status_t status;
    word_t        decode_count;
    word_t        cache_count;
  } stimulus_t;

  // Collisions of a write with a hardware update, counted per rule
  typedef enum int unsigned {
    MEET_STICKY,
    MEET_ERROR_COUNT,
    MEET_WAY_COUNT,
    MEET_RETIRE,
    MEET_BIST_FAULT,
    MEET_UNCORRECTABLE,
    MEET_READ_ONLY,
    MEET_REQUEST,
    MEETS
  } meet_e;

  logic clk;
  logic rst_n;
  stimulus_t stimulus;
  word_t ifu_apb_prdata;
  logic ifu_apb_pready;
  logic ifu_apb_pslverr;
  regs_control_t regs_safety_control;

  field_t fields[$];
  int unsigned offsets[$];
  word_t stored[int unsigned];
  bit model_ready;
  int unsigned errors;
  int unsigned checks;
  int unsigned accesses;
  int unsigned refusals;
  int unsigned meets[MEETS];
  int unsigned status_permille;

  kh_regs u_regs (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .apb_ifu_psel             (stimulus.psel),
      .apb_ifu_penable          (stimulus.penable),
      .apb_ifu_pwrite           (stimulus.pwrite),
      .apb_ifu_paddr            (stimulus.paddr),
      .apb_ifu_pwdata           (stimulus.pwdata),
      .apb_ifu_pstrb            (stimulus.pstrb),
      .apb_ifu_pprot            (3'b000),
      .ifu_apb_prdata           (ifu_apb_prdata),
      .ifu_apb_pready           (ifu_apb_pready),
      .ifu_apb_pslverr          (ifu_apb_pslverr),
      .regs_safety_control      (regs_safety_control),
      .safety_regs_status       (stimulus.status),
      .deliver_regs_decode_count(stimulus.decode_count),
      .deliver_regs_cache_count (stimulus.cache_count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Report a mismatch, up to a limit
  function automatic void report(string message);
    /*verilator no_inline_task*/
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR: %0t: %s", $time, message);
  endfunction

  // Split a line of the table at its commas
  function automatic void split(string line, ref string parts[$]);
    /*verilator no_inline_task*/
    int unsigned start;
    parts.delete();
    start = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == ",") begin
        parts.push_back(line.substr(start, i - 1));
        start = i + 1;
      end
    end
    parts.push_back(line.substr(start, line.len() - 1));
  endfunction

  // Read the register table, the source of the reset values and access types
  task automatic read_table();
    /*verilator no_inline_task*/
    int    file;
    string line;
    string parts[$];
    bit    header;
    file = $fopen(TABLE_PATH, "r");
    if (file == 0) begin
      report($sformatf("cannot open %s", TABLE_PATH));
      return;
    end
    header = 1'b1;
    while ($fgets(line, file) != 0) begin
      field_t field;
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == "\r")) begin
        line = line.substr(0, line.len() - 2);
      end
      if (line.len() == 0) continue;
      if (header) begin
        header = 1'b0;
        continue;
      end
      split(line, parts);
      if (parts.size() < 8) begin
        report($sformatf("table line with %0d columns: %s", parts.size(), line));
        continue;
      end
      field.register = parts[0];
      field.offset = parts[1].substr(2, parts[1].len() - 1).atohex();
      field.name = parts[2];
      field.msb = parts[3].atoi();
      field.lsb = parts[4].atoi();
      field.access = parts[5];
      field.reset = parts[6].substr(2, parts[6].len() - 1).atohex();
      fields.push_back(field);
      if (!(field.offset inside {offsets})) offsets.push_back(field.offset);
    end
    $fclose(file);
  endtask

  function automatic int unsigned offset_of(string register);
    /*verilator no_inline_task*/
    foreach (fields[i]) if (fields[i].register == register) return fields[i].offset;
    report($sformatf("register %s is not in the table", register));
    return 32'hFFFF_FFFF;
  endfunction

  function automatic field_t field_of(string register, string name);
    /*verilator no_inline_task*/
    foreach (fields[i]) if (fields[i].register == register && fields[i].name == name) return fields[i];
    report($sformatf("field %s.%s is not in the table", register, name));
    return fields[0];
  endfunction

  function automatic word_t mask_of(field_t field);
    /*verilator no_inline_task*/
    return ((word_t'(1) << (field.msb - field.lsb + 1)) - 1) << field.lsb;
  endfunction

  function automatic word_t get(string register, string name);
    /*verilator no_inline_task*/
    field_t field = field_of(register, name);
    return (stored[field.offset] & mask_of(field)) >> field.lsb;
  endfunction

  function automatic void put(string register, string name, word_t value);
    /*verilator no_inline_task*/
    field_t field = field_of(register, name);
    stored[field.offset] = (stored[field.offset] & ~mask_of(field)) |
        ((value << field.lsb) & mask_of(field));
  endfunction

  function automatic word_t saturate(longint unsigned value, longint unsigned maximum);
    /*verilator no_inline_task*/
    return word_t'(value > maximum ? maximum : value);
  endfunction

  // Model: the table's reset values
  function automatic void model_reset();
    /*verilator no_inline_task*/
    foreach (offsets[i]) stored[offsets[i]] = '0;
    foreach (fields[i]) begin
      stored[fields[i].offset] |= (fields[i].reset << fields[i].lsb) & mask_of(fields[i]);
    end
    model_ready = 1'b0;
  endfunction

  // Model: access refused as the error responses list them
  function automatic bit model_refused(stimulus_t in);
    /*verilator no_inline_task*/
    bit known;
    bit writable;
    known = 1'b0;
    writable = 1'b0;
    foreach (fields[i]) begin
      if (fields[i].offset == in.paddr) begin
        known = 1'b1;
        if (fields[i].access != "RO") writable = 1'b1;
      end
    end
    if (!known) return 1'b1;
    return in.pwrite && (!writable || in.pstrb != 4'hF);
  endfunction

  // Model: the value a read returns, stored fields with the live status fields over them
  function automatic word_t model_read(stimulus_t in);
    /*verilator no_inline_task*/
    word_t value;
    regs_status_t status = in.status;
    if (!stored.exists(in.paddr)) return '0;
    value = stored[in.paddr];
    foreach (fields[i]) begin
      if (fields[i].offset == in.paddr && fields[i].access == "W1S") begin
        value &= ~mask_of(fields[i]);
      end
    end
    case (in.paddr)
      offset_of("STATUS"):
      value = word_t'({
        status.event_queued,
        status.pin,
        status.fault_pending,
        status.bist_running,
        status.safe_state,
        status.init_done
      });
      offset_of("SAFE_CONTROL"): value |= word_t'(status.reenable_latched) << 1;
      offset_of("SAFE_STATUS"): begin
        value &= ~word_t'(32'h7);
        value |= word_t'({status.reenable_latched, status.clean_pass, status.safe_state});
      end
      offset_of("BIST_SLICE"): begin
        value &= ~word_t'(32'h17F);
        value |= word_t'(status.slice) | (word_t'(status.rerun) << 8);
      end
      offset_of("DECODE_UOPS"): value = in.decode_count;
      offset_of("CACHE_UOPS"): value = in.cache_count;
      default: ;
    endcase
    return value;
  endfunction

  // Model: the control values shown in this cycle
  function automatic regs_control_t model_control(stimulus_t in);
    /*verilator no_inline_task*/
    regs_control_t control;
    bit taken;
    taken = model_ready && in.psel && in.penable && in.pwrite && !model_refused(in);
    control = '0;
    control.predict_enable = get("CONTROL", "PREDICT_ENABLE");
    control.predict_enable_next = taken && in.paddr == offset_of("CONTROL") ? in.pwdata[0]
                                                                           : control.predict_enable;
    control.ucache_enable = get("CONTROL", "UCACHE_ENABLE");
    control.event_enable = get("CONTROL", "EVENT_ENABLE");
    control.pending_enable = get("CONTROL", "PENDING_ENABLE");
    control.safe_request = taken && in.paddr == offset_of("SAFE_CONTROL") && in.pwdata[0];
    control.reenable = taken && in.paddr == offset_of("SAFE_CONTROL") && in.pwdata[1];
    control.slice_interval = get("SLICE_INTERVAL", "INTERVAL");
    control.bist_enable = get("BIST_CONTROL", "ENABLE");
    control.error_status = {stored[offset_of("ERROR_STATUS_1")], stored[offset_of("ERROR_STATUS_0")]};
    if (taken && in.paddr == offset_of("ERROR_STATUS_0")) control.error_clear[31:0] = in.pwdata;
    if (taken && in.paddr == offset_of("ERROR_STATUS_1")) control.error_clear[63:32] = in.pwdata;
    control.corrected_count = get("ERROR_COUNT", "CORRECTED");
    control.detected_count = get("ERROR_COUNT", "DETECTED");
    control.corrected_limit = get("ERROR_LIMIT", "CORRECTED_LIMIT");
    control.detected_limit = get("ERROR_LIMIT", "DETECTED_LIMIT");
    for (int way = 0; way < RETIRE_WAYS; way++) begin
      control.way_count[way] = get("WAY_COUNT", $sformatf("WAY%0d", way));
      control.last_uncorrectable[way].valid =
          get($sformatf("UNCORRECTABLE_%0d", way / 2), $sformatf("WAY%0d_VALID", way));
      control.last_uncorrectable[way].set =
          get($sformatf("UNCORRECTABLE_%0d", way / 2), $sformatf("WAY%0d_SET", way));
    end
    control.way_limit = get("WAY_LIMIT", "LIMIT");
    control.retired_ways = get("RETIRE", "MASK");
    control.retire_limit = get("RETIRE_LIMIT", "LIMIT");
    return control;
  endfunction

  // Model: the clock edge, a software write first and the hardware rules over it
  function automatic void model_edge(stimulus_t in);
    /*verilator no_inline_task*/
    regs_status_t status = in.status;
    bit taken;
    int unsigned address;
    taken = model_ready && in.psel && in.penable && in.pwrite && !model_refused(in);
    address = in.paddr;

    // Count the collisions
    if (taken) begin
      if (address inside {offset_of("ERROR_STATUS_0"), offset_of("ERROR_STATUS_1")} &&
          (status.error_set & {2{in.pwdata}}) != 0)
        meets[MEET_STICKY]++;
      if (address == offset_of("ERROR_COUNT") &&
          (status.corrected_increment != 0 || status.detected_increment != 0))
        meets[MEET_ERROR_COUNT]++;
      if (address == offset_of("WAY_COUNT") && status.way_increment != 0) meets[MEET_WAY_COUNT]++;
      if (address == offset_of("RETIRE") && (status.retire_set & ~in.pwdata[3:0]) != 0)
        meets[MEET_RETIRE]++;
      if (address == offset_of("BIST_FAULT") && in.pwdata[31] && status.bist_fault_record)
        meets[MEET_BIST_FAULT]++;
      if (address inside {offset_of("UNCORRECTABLE_0"), offset_of("UNCORRECTABLE_1")} &&
          status.uncorrectable_record != 0)
        meets[MEET_UNCORRECTABLE]++;
      if (address == offset_of("SAFE_CONTROL") && in.pwdata[1:0] != 0) meets[MEET_REQUEST]++;
    end
    if (model_ready && in.psel && in.penable && in.pwrite && model_refused(in) &&
        address inside {offset_of("BIST_STATUS"), offset_of("SAFE_STATUS"), offset_of("BIST_SLICE")} &&
        (status.pass_record || status.transient_record || status.safe_entry_record ||
         status.late_record))
      meets[MEET_READ_ONLY]++;

    // Apply the write by access type
    if (taken) begin
      foreach (fields[i]) begin
        if (fields[i].offset == address) begin
          word_t mask = mask_of(fields[i]);
          case (fields[i].access)
            "RW": stored[address] = (stored[address] & ~mask) | (in.pwdata & mask);
            "W1C": stored[address] &= ~(in.pwdata & mask);
            default: ;
          endcase
        end
      end
    end

    // Apply the hardware updates
    stored[offset_of("ERROR_STATUS_0")] |= status.error_set[31:0];
    stored[offset_of("ERROR_STATUS_1")] |= status.error_set[63:32];
    put("ERROR_COUNT", "CORRECTED", saturate(
        longint'(get("ERROR_COUNT", "CORRECTED")) + status.corrected_increment, COUNT_MAX));
    put("ERROR_COUNT", "DETECTED", saturate(
        longint'(get("ERROR_COUNT", "DETECTED")) + status.detected_increment, COUNT_MAX));
    for (int way = 0; way < RETIRE_WAYS; way++) begin
      string name = $sformatf("WAY%0d", way);
      string record = $sformatf("UNCORRECTABLE_%0d", way / 2);
      // A decay strobe takes one from a nonzero count that neither counts nor is written now
      if (status.way_decay && status.way_increment[way] == 0 &&
          !(taken && address == offset_of("WAY_COUNT")) && get("WAY_COUNT", name) != 0)
        put("WAY_COUNT", name, get("WAY_COUNT", name) - 1);
      else
        put("WAY_COUNT", name, saturate(
            longint'(get("WAY_COUNT", name)) + status.way_increment[way], 8'hFF));
      if (status.uncorrectable_record[way]) begin
        put(record, $sformatf("WAY%0d_VALID", way), 1);
        put(record, $sformatf("WAY%0d_SET", way), status.uncorrectable_set[way]);
      end
    end
    put("RETIRE", "MASK", get("RETIRE", "MASK") | status.retire_set);
    if (status.bist_fault_record) begin
      put("BIST_FAULT", "VALID", 1);
      put("BIST_FAULT", "BIT", status.bist_fault.bit_index);
      put("BIST_FAULT", "ROW", status.bist_fault.row);
      put("BIST_FAULT", "BANK", status.bist_fault.bank);
      put("BIST_FAULT", "ARRAY", status.bist_fault.array);
    end
    if (status.safe_entry_record) begin
      put("SAFE_STATUS", "SOURCE", status.safe_source);
      put("SAFE_STATUS", "ENTRIES", saturate(longint'(get("SAFE_STATUS", "ENTRIES")) + 1,
                                             COUNT_MAX));
    end
    if (status.pass_record) put("BIST_STATUS", "PASSES", get("BIST_STATUS", "PASSES") + 1);
    if (status.transient_record) begin
      put("BIST_STATUS", "TRANSIENTS", saturate(longint'(get("BIST_STATUS", "TRANSIENTS")) + 1,
                                                COUNT_MAX));
    end
    if (status.late_record) begin
      put("BIST_SLICE", "LATE", saturate(longint'(get("BIST_SLICE", "LATE")) + 1, 8'hFF));
    end
    model_ready = 1'b1;
  endfunction

  // Compare the outputs of this cycle with the model
  function automatic void check_cycle(stimulus_t in);
    /*verilator no_inline_task*/
    regs_control_t want_control;
    bit access;
    checks++;
    if (!rst_n) begin
      if (ifu_apb_pready !== 1'b0) report("PREADY is not low in reset");
      return;
    end
    if (ifu_apb_pready !== model_ready) begin
      report($sformatf("PREADY %b, expected %b", ifu_apb_pready, model_ready));
    end
    access = model_ready && in.psel && in.penable;
    if (access) begin
      bit want_error = model_refused(in);
      if (ifu_apb_pslverr !== want_error) begin
        report($sformatf("%s at %h strobe %b: PSLVERR %b, expected %b", in.pwrite ? "write" : "read",
                         in.paddr, in.pstrb, ifu_apb_pslverr, want_error));
      end
      if (!in.pwrite) begin
        word_t want_data = want_error ? '0 : model_read(in);
        if (ifu_apb_prdata !== want_data) begin
          report($sformatf("read at %h returned %h, expected %h", in.paddr, ifu_apb_prdata,
                           want_data));
        end
      end
    end else if (ifu_apb_pslverr !== 1'b0) begin
      report("PSLVERR high outside an access phase");
    end
    want_control = model_control(in);
    if (regs_safety_control !== want_control) begin
      report($sformatf("control %h, expected %h", regs_safety_control, want_control));
    end
  endfunction

  // Random hardware updates of one cycle
  function automatic regs_status_t random_status();
    /*verilator no_inline_task*/
    regs_status_t status;
    status = '0;
    status.init_done = 1'($urandom);
    status.safe_state = 1'($urandom);
    status.bist_running = 1'($urandom);
    status.fault_pending = 1'($urandom);
    status.pin = 1'($urandom);
    status.event_queued = 1'($urandom);
    status.clean_pass = 1'($urandom);
    status.reenable_latched = 1'($urandom);
    status.safe_source = fault_source_e'($urandom);
    status.slice = SLICE_INDEX_WIDTH'($urandom_range(SLICES - 1));
    status.rerun = 1'($urandom);
    status.uncorrectable_set = {$urandom, $urandom};
    status.bist_fault = bist_fault_t'({$urandom, $urandom});
    if ($urandom_range(999) < status_permille) begin
      status.error_set = fault_bits_t'(1) << $urandom_range(FAULT_BITS - 1);
      status.corrected_increment = ERROR_INCREMENT_WIDTH'($urandom_range(3));
      status.detected_increment = $urandom_range(9) == 0 ? '1 : ERROR_INCREMENT_WIDTH'(
          $urandom_range(2));
      for (int way = 0; way < RETIRE_WAYS; way++) begin
        status.way_increment[way] = $urandom_range(3) == 0 ? 2'($urandom) : 2'd0;
      end
      status.way_decay = $urandom_range(7) == 0;
      status.retire_set = $urandom_range(3) == 0 ? retire_mask_t'(1) << $urandom_range(3) : '0;
      status.uncorrectable_record = $urandom_range(2) == 0 ? 4'($urandom) : '0;
      status.safe_entry_record = $urandom_range(3) == 0;
      status.pass_record = $urandom_range(3) == 0;
      status.transient_record = $urandom_range(3) == 0;
      status.bist_fault_record = $urandom_range(3) == 0;
      status.late_record = $urandom_range(3) == 0;
    end
    return status;
  endfunction

  // One cycle: inputs set after the edge, outputs checked errors_before the next
  task automatic cycle(stimulus_t in);
    /*verilator no_inline_task*/
    stimulus = in;
    #3;
    check_cycle(in);
    @(posedge clk);
    if (rst_n) model_edge(in);
    #1;
  endtask

  function automatic stimulus_t quiet();
    /*verilator no_inline_task*/
    stimulus_t in;
    in = '0;
    in.status = random_status();
    in.decode_count = $urandom;
    in.cache_count = $urandom;
    in.paddr = 12'($urandom);
    in.pwdata = $urandom;
    return in;
  endfunction

  // One APB access, setup then access phase; the status of the access phase may be given
  task automatic apb(bit write, int unsigned address, word_t data, logic [3:0] strobe = 4'hF,
                     bit given = 1'b0, regs_status_t status = '0);
    /*verilator no_inline_task*/
    stimulus_t in;
    in = quiet();
    in.psel = 1'b1;
    in.pwrite = write;
    in.paddr = 12'(address);
    in.pwdata = data;
    in.pstrb = write ? strobe : 4'h0;
    cycle(in);
    in.penable = 1'b1;
    in.status = given ? status : random_status();
    if (model_refused(in)) refusals++;
    accesses++;
    cycle(in);
  endtask

  task automatic idle(int unsigned count);
    /*verilator no_inline_task*/
    repeat (count) cycle(quiet());
  endtask

  // A status with no updates and fixed levels
  function automatic regs_status_t still_status();
    /*verilator no_inline_task*/
    regs_status_t status;
    status = '0;
    return status;
  endfunction

  // Reset values: read every listed register with the levels low
  task automatic check_reset_values();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    $display("test regs: reset values of %0d fields in %0d registers", fields.size(),
             offsets.size());
    foreach (offsets[i]) apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
    $display("test regs: reset values, %0d errors", errors - errors_before);
  endtask

  // Access types: every field written with ones and with zeros, read back with no updates
  task automatic check_access_types();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    $display("test regs: access types");
    foreach (offsets[i]) begin
      apb(1, offsets[i], '1, 4'hF, 1'b1, still_status());
      apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
      apb(1, offsets[i], 32'h0, 4'hF, 1'b1, still_status());
      apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
      apb(1, offsets[i], 32'hA5A5_5A5A, 4'hF, 1'b1, still_status());
      apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
    end
    $display("test regs: access types, %0d errors", errors - errors_before);
  endtask

  // Error responses: unlisted and unaligned addresses, partial strobes, read-only registers
  task automatic check_error_responses();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    int unsigned refused_before = refusals;
    $display("test regs: error responses");
    for (int unsigned address = 0; address < 12'h080; address++) begin
      apb(0, address, '0);
      apb(1, address, $urandom, 4'hF);
    end
    for (int unsigned trial = 0; trial < 200; trial++) begin
      int unsigned address = $urandom_range(12'hFFF);
      logic [3:0] strobe = 4'($urandom_range(14));
      apb(1, offsets[$urandom_range(offsets.size() - 1)], $urandom, strobe);
      apb($urandom_range(1), address, $urandom, 4'($urandom));
    end
    $display("test regs: error responses, %0d refused, %0d errors", refusals - refused_before,
             errors - errors_before);
  endtask

  // Each rule of a write meeting a hardware update, forced into one cycle
  task automatic check_meets();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    regs_status_t status;
    $display("test regs: writes meeting hardware updates");
    for (int unsigned trial = 0; trial < 40; trial++) begin
      status = still_status();
      status.error_set = fault_bits_t'(1) << $urandom_range(FAULT_BITS - 1);
      apb(1, offset_of("ERROR_STATUS_0"), '1, 4'hF, 1'b1, status);
      apb(1, offset_of("ERROR_STATUS_1"), '1, 4'hF, 1'b1, status);
      apb(0, offset_of("ERROR_STATUS_0"), '0);
      apb(0, offset_of("ERROR_STATUS_1"), '0);

      status = still_status();
      status.corrected_increment = ERROR_INCREMENT_WIDTH'($urandom_range(1, 100));
      status.detected_increment = ERROR_INCREMENT_WIDTH'($urandom_range(1, 100));
      apb(1, offset_of("ERROR_COUNT"), trial % 2 ? 32'hFFF0_FFFE : 32'h0, 4'hF, 1'b1, status);
      apb(0, offset_of("ERROR_COUNT"), '0);

      status = still_status();
      for (int way = 0; way < RETIRE_WAYS; way++) status.way_increment[way] = 2'($urandom_range(3));
      apb(1, offset_of("WAY_COUNT"), trial % 2 ? 32'hFEFF_FDFE : 32'h0, 4'hF, 1'b1, status);
      apb(0, offset_of("WAY_COUNT"), '0);

      status = still_status();
      status.retire_set = retire_mask_t'(1) << (trial % RETIRE_WAYS);
      apb(1, offset_of("RETIRE"), 32'h0, 4'hF, 1'b1, status);
      apb(0, offset_of("RETIRE"), '0);

      status = still_status();
      status.bist_fault_record = 1'b1;
      status.bist_fault = bist_fault_t'({$urandom, $urandom});
      apb(1, offset_of("BIST_FAULT"), 32'h8000_0000, 4'hF, 1'b1, status);
      apb(0, offset_of("BIST_FAULT"), '0);
      apb(1, offset_of("BIST_FAULT"), 32'h8000_0000, 4'hF, 1'b1, still_status());
      apb(0, offset_of("BIST_FAULT"), '0);

      status = still_status();
      status.uncorrectable_record = 4'($urandom_range(1, 15));
      status.uncorrectable_set = {$urandom, $urandom};
      apb(1, offset_of(trial % 2 ? "UNCORRECTABLE_1" : "UNCORRECTABLE_0"), '1, 4'hF, 1'b1, status);
      apb(0, offset_of("UNCORRECTABLE_0"), '0);
      apb(0, offset_of("UNCORRECTABLE_1"), '0);

      status = still_status();
      status.pass_record = 1'b1;
      status.transient_record = 1'b1;
      status.safe_entry_record = 1'b1;
      status.safe_source = fault_source_e'($urandom);
      status.late_record = 1'b1;
      apb(1, offset_of("BIST_STATUS"), '0, 4'hF, 1'b1, status);
      apb(1, offset_of("SAFE_STATUS"), '0, 4'hF, 1'b1, status);
      apb(1, offset_of("BIST_SLICE"), '0, 4'hF, 1'b1, status);
      apb(0, offset_of("BIST_STATUS"), '0);
      apb(0, offset_of("SAFE_STATUS"), '0);
      apb(0, offset_of("BIST_SLICE"), '0);

      apb(1, offset_of("SAFE_CONTROL"), 32'(trial % 4), 4'hF, 1'b1, still_status());
      apb(0, offset_of("SAFE_CONTROL"), '0);
    end
    $display("test regs: writes meeting hardware updates, %0d errors", errors - errors_before);
  endtask

  // Random traffic over the listed registers and around them, with random updates
  task automatic random_traffic(int unsigned count);
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    $display("test regs: %0d random accesses", count);
    for (int unsigned access = 0; access < count; access++) begin
      int unsigned address;
      case ($urandom_range(9))
        0: address = $urandom_range(12'hFFF);
        1: address = offsets[$urandom_range(offsets.size() - 1)] + $urandom_range(1, 3);
        default: address = offsets[$urandom_range(offsets.size() - 1)];
      endcase
      apb($urandom_range(1), address, $urandom_range(3) == 0 ? '1 : $urandom,
          $urandom_range(7) == 0 ? 4'($urandom) : 4'hF);
      if ($urandom_range(3) == 0) idle($urandom_range(1, 3));
      if (access % 2000 == 1999) $display("test regs: %0d accesses, %0d errors", access + 1, errors);
    end
    $display("test regs: random accesses, %0d errors", errors - errors_before);
  endtask

  // Saturating and wrapping counts
  task automatic check_saturation();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    word_t passes_before = get("BIST_STATUS", "PASSES");
    stimulus_t in;
    $display("test regs: %0d cycles of BIST and entry records", SATURATE_CYCLES);
    for (int unsigned step = 0; step < SATURATE_CYCLES; step++) begin
      in = quiet();
      in.status = still_status();
      in.status.pass_record = 1'b1;
      in.status.transient_record = 1'b1;
      in.status.safe_entry_record = 1'b1;
      in.status.late_record = 1'b1;
      in.status.corrected_increment = '1;
      in.status.detected_increment = '1;
      in.status.way_increment = '1;
      cycle(in);
    end
    if (get("BIST_STATUS", "TRANSIENTS") != COUNT_MAX || get("SAFE_STATUS", "ENTRIES") != COUNT_MAX ||
        get("BIST_SLICE", "LATE") != 8'hFF ||
        get("BIST_STATUS", "PASSES") != (passes_before + SATURATE_CYCLES) % 65536)
      report("saturation phase did not reach the counts it was meant to");
    foreach (offsets[i]) apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
    $display("test regs: saturation, %0d errors", errors - errors_before);
  endtask

  // Reset during traffic, then an access in the first cycle after reset
  task automatic check_reset_in_traffic();
    /*verilator no_inline_task*/
    int unsigned errors_before = errors;
    stimulus_t in;
    $display("test regs: reset in mid-traffic");
    for (int unsigned trial = 0; trial < 20; trial++) begin
      apb(1, offset_of("CONTROL"), $urandom);
      in = quiet();
      in.psel = 1'b1;
      in.pwrite = 1'($urandom);
      in.paddr = 12'(offsets[$urandom_range(offsets.size() - 1)]);
      in.pstrb = 4'hF;
      cycle(in);
      in.penable = 1'b1;
      stimulus = in;
      #2;
      rst_n = 1'b0;
      model_reset();
      #1;
      if (ifu_apb_pready !== 1'b0) report("PREADY is not low once reset is asserted");
      @(posedge clk);
      #1;
      repeat (trial % 3) cycle(quiet());
      rst_n = 1'b1;
      apb(0, offsets[$urandom_range(offsets.size() - 1)], '0, 4'h0, 1'b1, still_status());
      apb(trial % 2, offset_of("ERROR_COUNT"), $urandom);
      foreach (offsets[i]) apb(0, offsets[i], '0, 4'h0, 1'b1, still_status());
    end
    $display("test regs: reset in mid-traffic, %0d errors", errors - errors_before);
  endtask

  initial begin
    errors = 0;
    checks = 0;
    accesses = 0;
    refusals = 0;
    status_permille = 0;
    foreach (meets[i]) meets[i] = 0;
    rst_n = 1'b0;
    stimulus = '0;
    read_table();
    $display("test regs: %0d fields read from %s", fields.size(), TABLE_PATH);
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    cycle(quiet());
    rst_n = 1'b1;

    // Access in the first cycle after reset, then the reset values
    check_reset_values();
    check_access_types();
    check_error_responses();
    check_meets();
    status_permille = 300;
    random_traffic(RANDOM_ACCESSES);
    check_saturation();
    check_reset_in_traffic();

    foreach (meets[i]) begin
      meet_e rule;
      rule = meet_e'(i);
      $display("test regs: %0d writes met a hardware update under rule %s", meets[i], rule.name());
      if (meets[i] == 0) begin
        report($sformatf("no write met a hardware update under rule %s", rule.name()));
      end
    end
    $display("result: %0d accesses (%0d refused), %0d cycles checked, %0d errors", accesses,
             refusals, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
