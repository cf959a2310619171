// iTLB bus-functional model

module kh_itlb_bfm
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  logic [      PC_WIDTH-1:0] req_vaddr,
    input  logic [FETCH_ID_WIDTH-1:0] req_id,
    output logic                      resp_valid,
    output logic [FETCH_ID_WIDTH-1:0] resp_id,
    output logic [     PPN_WIDTH-1:0] resp_ppn,
    output logic                      resp_page_fault,
    output logic                      resp_access_fault
);

  typedef struct {
    logic [PC_WIDTH-1:0]       vaddr;
    logic [FETCH_ID_WIDTH-1:0] id;
    longint unsigned           due;
  } pending_t;

  pending_t pending[$];
  longint unsigned cycle;
  longint unsigned last_due;
  bit force_ready;

  // Keep ready high after reset
  task automatic hold_ready(bit enable);
    /*verilator no_inline_task*/
    force_ready = enable;
  endtask

  // Drive ready into the first cycle after reset
  task automatic preset_first_cycle();
    req_ready = 1'b1;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending.delete();
      cycle = 0;
      last_due = 0;
      req_ready <= force_ready;
      resp_valid <= 1'b0;
      resp_id <= '0;
      resp_ppn <= '0;
      resp_page_fault <= 1'b0;
      resp_access_fault <= 1'b0;
    end else begin
      pending_t entry;
      cycle++;

      // Accept a request
      if (req_valid && req_ready) begin
        automatic longint unsigned due = cycle + $urandom_range(itlb_max_latency, itlb_min_latency) - 1;
        if (due <= last_due && pending.size() > 0) due = last_due + 1;
        entry.vaddr = req_vaddr;
        entry.id = req_id;
        entry.due = due;
        last_due = due;
        pending.push_back(entry);
        if (req_vaddr[WINDOW_OFFSET_WIDTH-1:0] != 0)
          fail($sformatf("iTLB request address %h is not window aligned", req_vaddr));
      end

      // Answer the oldest request when it is due
      if (pending.size() > 0 && pending[0].due <= cycle) begin
        logic [PPN_WIDTH-1:0] ppn;
        logic page_fault, access_fault;
        entry = pending.pop_front();
        kh_ref_pkg::translate(entry.vaddr, ppn, page_fault, access_fault);
        resp_valid <= 1'b1;
        resp_id <= entry.id;
        resp_ppn <= ppn;
        resp_page_fault <= page_fault;
        resp_access_fault <= access_fault;
        if (page_fault) itlb_page_fault_seen++;
        if (access_fault) itlb_access_fault_seen++;
      end else begin
        resp_valid <= 1'b0;
        resp_id <= FETCH_ID_WIDTH'($urandom);
        resp_ppn <= PPN_WIDTH'($urandom);
        resp_page_fault <= 1'($urandom);
        resp_access_fault <= 1'($urandom);
      end

      // Request backpressure
      req_ready <= force_ready || ($urandom_range(99, 0) < itlb_ready_percent);
    end
  end

endmodule
