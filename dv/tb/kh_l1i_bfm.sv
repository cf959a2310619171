// L1I bus-functional model

module kh_l1i_bfm
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          req_valid,
    output logic                          req_ready,
    input  logic [        PA_WIDTH-1:0]   req_paddr,
    input  logic [  FETCH_ID_WIDTH-1:0]   req_id,
    output logic                          resp_valid,
    output logic [  FETCH_ID_WIDTH-1:0]   resp_id,
    output logic [     WINDOW_BITS-1:0]   resp_data,
    output l1i_status_e [CHUNK_COUNT-1:0] resp_status,
    output logic                          resp_access_fault,
    output logic                          evict_valid,
    input  logic                          evict_ready,
    output logic [        PA_WIDTH-1:0]   evict_paddr
);

  typedef struct {
    logic [PA_WIDTH-1:0]       paddr;
    logic [FETCH_ID_WIDTH-1:0] id;
    longint unsigned           due;
  } pending_t;

  pending_t pending[$];
  longint unsigned cycle;
  longint unsigned last_due;
  int unsigned evict_wait;
  bit force_ready;
  bit notice_directed;

  // Last window answered, for tests that act while it is decoded
  logic [PA_WIDTH-1:0] last_answer_paddr;
  longint unsigned answers;

  function automatic logic [PA_WIDTH-1:0] random_line();
    /*verilator no_inline_task*/
    logic [63:0] value = {$urandom, $urandom};
    return {value[PA_WIDTH-1:6], 6'b0};
  endfunction

  // Keep ready high after reset
  task automatic hold_ready(bit enable);
    /*verilator no_inline_task*/
    force_ready = enable;
  endtask

  // Drive ready and an eviction notice into the first cycle after reset
  task automatic preset_first_cycle();
    req_ready = 1'b1;
    evict_valid = 1'b1;
    evict_paddr = random_line();
  endtask

  function automatic logic [WINDOW_BITS-1:0] noise();
    /*verilator no_inline_task*/
    logic [WINDOW_BITS-1:0] value;
    for (int word = 0; word < WINDOW_BITS / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      cycle = 0;
      last_due = 0;
      evict_wait = 0;
      notice_directed = 0;
      req_ready <= force_ready;
      resp_valid <= 1'b0;
      resp_id <= '0;
      resp_data <= '0;
      resp_status <= '0;
      resp_access_fault <= 1'b0;
      evict_valid <= 1'b0;
      evict_paddr <= '0;
    end else begin
      pending_t entry;
      cycle++;

      // Accept a request
      if (req_valid && req_ready) begin
        automatic longint unsigned due = cycle + $urandom_range(l1i_max_latency, l1i_min_latency) - 1;
        if (due <= last_due && pending.size() > 0) due = last_due + 1;
        entry.paddr = req_paddr;
        entry.id = req_id;
        entry.due = due;
        last_due = due;
        pending.push_back(entry);
        if (req_paddr[WINDOW_OFFSET_WIDTH-1:0] != 0)
          fail($sformatf("L1I request address %h is not window aligned", req_paddr));
      end

      // Answer the oldest request when it is due. Answers pause around a directed notice, so that
      // every answer is clearly before or after it.
      if (pending.size() > 0 && pending[0].due <= cycle && !directed_notice_pending && !notice_directed) begin
        logic [WINDOW_BITS-1:0] data;
        l1i_status_e [CHUNK_COUNT-1:0] status;
        logic access_fault;
        entry = pending.pop_front();
        kh_ref_pkg::l1i_read(entry.paddr, data, status, access_fault);
        resp_valid <= 1'b1;
        resp_id <= entry.id;
        resp_data <= data;
        resp_status <= status;
        resp_access_fault <= access_fault;
        window_reads[entry.paddr] = window_reads.exists(entry.paddr) ? window_reads[entry.paddr] + 1 : 1;
        for (int chunk = 0; chunk < CHUNK_COUNT; chunk++) begin
          l1i_status_seen[status[chunk]]++;
          if (status[chunk] == L1I_UNCORRECTABLE)
            window_uncorrectable[entry.paddr] = window_uncorrectable.exists(entry.paddr) ?
                window_uncorrectable[entry.paddr] + 1 : 1;
        end
        if (access_fault) l1i_access_fault_seen++;
        last_answer_paddr = entry.paddr;
        answers++;
      end else begin
        resp_valid <= 1'b0;
        resp_id <= FETCH_ID_WIDTH'($urandom);
        resp_data <= noise();
        for (int chunk = 0; chunk < CHUNK_COUNT; chunk++) resp_status[chunk] <= l1i_status_e'($urandom_range(3, 0));
        resp_access_fault <= 1'($urandom);
      end

      // Request backpressure
      req_ready <= force_ready || ($urandom_range(99, 0) < l1i_ready_percent);

      // Eviction notices, held until taken
      if (evict_valid && evict_ready) begin
        evictions++;
        evict_valid <= 1'b0;
        evict_wait = 0;

        // A directed notice rewrites its line once it is taken
        if (notice_directed) begin
          notice_directed = 0;
          directed_notices++;
          apply_patches(notice_patches, 1'b1);
          if (directed_notice_flush) begin
            directed_flush_cache = 1'b0;
            directed_flush_pending = 1;
          end
        end
      end else if (evict_valid) begin
        evict_wait++;
        if (evict_wait == 200) fail("eviction notice not taken within 200 cycles");
      end else if (directed_notice_pending) begin
        directed_notice_pending = 0;
        notice_directed = 1;
        evict_valid <= 1'b1;
        evict_paddr <= directed_notice_paddr;
      end else if ($urandom_range(99, 0) < evict_percent) begin
        evict_valid <= 1'b1;
        evict_paddr <= random_line();
      end
    end
  end

endmodule
