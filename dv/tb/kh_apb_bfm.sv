// APB master bus-functional model

module kh_apb_bfm
  import kh_pkg::*;
  import kh_tb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    output logic                        psel,
    output logic                        penable,
    output logic                        pwrite,
    output logic [  APB_ADDR_WIDTH-1:0] paddr,
    output logic [  APB_DATA_WIDTH-1:0] pwdata,
    output logic [APB_DATA_WIDTH/8-1:0] pstrb,
    output logic [                 2:0] pprot,
    input  logic [  APB_DATA_WIDTH-1:0] prdata,
    input  logic                        pready,
    input  logic                        pslverr
);

  timeunit 1ns;
  timeprecision 1ps;

  localparam int unsigned MAX_WAIT = 16;

  bit busy;
  int unsigned reset_aborts;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic idle();
    /*verilator no_inline_task*/
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'($urandom);
    paddr <= APB_ADDR_WIDTH'($urandom);
    pwdata <= $urandom;
    pstrb <= 4'($urandom);
    pprot <= 3'($urandom);
  endtask

  // One access; with now set, the setup phase starts in the current cycle. The answer is checked
  // against the register table: PSLVERR as the error rules give it, zero read data on an error and
  // zero in the bits that no field names.
  task automatic access(input bit write, input logic [APB_ADDR_WIDTH-1:0] address,
                        input logic [APB_DATA_WIDTH-1:0] data, input bit now,
                        output logic [APB_DATA_WIDTH-1:0] read_data, output logic error,
                        input logic [APB_DATA_WIDTH/8-1:0] strobe = 4'b1111);
    /*verilator no_inline_task*/
    int waits = 0;
    bit expected_error;
    bit cut = 0;
    int unsigned resets_before;
    if (!now) while (busy) @(posedge clk);
    busy = 1;
    read_data = 'x;
    error = 'x;
    if (!now) @(posedge clk);
    resets_before = reset_count;
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? strobe : 4'b0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      // A reset at any time in the access ends it, as it resets the master
      if (!rst_n || reset_count != resets_before) begin
        cut = 1;
        break;
      end
      if (pready) begin
        read_data = prdata;
        error = pslverr;
        break;
      end
      waits++;
      if (waits == MAX_WAIT) begin
        fail($sformatf("APB access to %h not answered within %0d wait states", address, MAX_WAIT));
        break;
      end
    end
    idle();
    if (!cut && waits < MAX_WAIT) begin
      apb_accesses++;
      expected_error = kh_reg_map_pkg::expect_error(write, address, write ? strobe : 4'b0);
      if (waits != 0)
        fail($sformatf("APB %s at %h took %0d wait states, the register block adds none",
                       write ? "write" : "read", address, waits));
      if (error !== expected_error)
        fail($sformatf("APB %s at %h (%s) strobe %b answered with PSLVERR %b, expected %b",
                       write ? "write" : "read", address, kh_reg_map_pkg::name_of(address), strobe, error,
                       expected_error));
      if (!write && expected_error && read_data !== '0)
        fail($sformatf("APB read at %h answered with an error and data %h, expected zero", address, read_data));
      if (!write && !expected_error && (read_data & ~kh_reg_map_pkg::mask(address)) !== '0)
        fail($sformatf("APB read of %s returned %h, whose bits %h are named by no field",
                       kh_reg_map_pkg::name_of(address), read_data, read_data & ~kh_reg_map_pkg::mask(address)));
    end else if (cut) begin
      reset_aborts++;
    end
    busy = 0;
  endtask

  task automatic read(input logic [APB_ADDR_WIDTH-1:0] address, input bit now = 0);
    /*verilator no_inline_task*/
    logic [APB_DATA_WIDTH-1:0] data;
    logic error;
    access(0, address, '0, now, data, error);
  endtask

  task automatic write(input logic [APB_ADDR_WIDTH-1:0] address, input logic [APB_DATA_WIDTH-1:0] data,
                       input bit now = 0);
    /*verilator no_inline_task*/
    logic [APB_DATA_WIDTH-1:0] unused;
    logic error;
    access(1, address, data, now, unused, error, $urandom_range(1, 0) ? 4'b1111 : 4'($urandom));
  endtask

  // Read that returns its data
  task automatic read_data(input logic [APB_ADDR_WIDTH-1:0] address, output logic [APB_DATA_WIDTH-1:0] data,
                           input bit now = 0);
    /*verilator no_inline_task*/
    logic error;
    access(0, address, '0, now, data, error);
  endtask

  // Write with every byte strobe, or the strobe given
  task automatic write_strobe(input logic [APB_ADDR_WIDTH-1:0] address, input logic [APB_DATA_WIDTH-1:0] data,
                              input logic [APB_DATA_WIDTH/8-1:0] strobe = 4'b1111, input bit now = 0);
    /*verilator no_inline_task*/
    logic [APB_DATA_WIDTH-1:0] unused;
    logic error;
    access(1, address, data, now, unused, error, strobe);
  endtask

  // Background traffic
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && !busy && $urandom_range(999, 0) < apb_permille) begin
        if ($urandom_range(1, 0)) read(APB_ADDR_WIDTH'($urandom) & 12'hffc);
        else if (!apb_spare_controls) write(APB_ADDR_WIDTH'($urandom) & 12'hffc, $urandom);
        else begin
          logic [APB_ADDR_WIDTH-1:0] address;
          address = APB_ADDR_WIDTH'($urandom) & 12'hffc;
          if (address == kh_reg_map_pkg::offset_of("CONTROL") || address == kh_reg_map_pkg::offset_of("SAFE_CONTROL"))
            read(address);
          else write(address, $urandom);
        end
      end
    end
  end

  // Register access with every strobe set, for tests that check the register block's answers
  task automatic register_access(input bit write, input logic [APB_ADDR_WIDTH-1:0] address,
                                 input logic [APB_DATA_WIDTH-1:0] data,
                                 output logic [APB_DATA_WIDTH-1:0] read_data, output logic error);
    /*verilator no_inline_task*/
    int waits = 0;
    while (busy) @(posedge clk);
    busy = 1;
    read_data = '0;
    error = 1'b1;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data;
    pstrb <= write ? 4'b1111 : 4'b0000;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (!rst_n) break;
      if (pready) begin
        read_data = prdata;
        error = pslverr;
        break;
      end
      waits++;
      if (waits == MAX_WAIT) begin
        fail($sformatf("APB access to %h not answered within %0d wait states", address, MAX_WAIT));
        break;
      end
    end
    idle();
    if (rst_n && waits < MAX_WAIT) apb_accesses++;
    busy = 0;
  endtask

  task automatic read_register(input logic [APB_ADDR_WIDTH-1:0] address,
                               output logic [APB_DATA_WIDTH-1:0] data, output logic error);
    /*verilator no_inline_task*/
    register_access(0, address, '0, data, error);
  endtask

  task automatic write_register(input logic [APB_ADDR_WIDTH-1:0] address,
                                input logic [APB_DATA_WIDTH-1:0] data, output logic error);
    /*verilator no_inline_task*/
    logic [APB_DATA_WIDTH-1:0] unused;
    register_access(1, address, data, unused, error);
  endtask

endmodule
