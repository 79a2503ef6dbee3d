// APB4 master

// Testbench arithmetic mixes widths on purpose
// verilator lint_off WIDTHEXPAND
// verilator lint_off WIDTHTRUNC

module msk_tb_apb
  import msk_pkg::*;
  import msk_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_STRB_W-1:0] pstrb,
    output logic [2:0] pprot,
    input logic [APB_DATA_W-1:0] prdata,
    input logic pready,
    input logic pslverr
);

  localparam int unsigned READY_TIMEOUT = 256;

  // Settings, changed by the tests
  logic [2:0] default_prot;
  int unsigned max_gap;
  bit verbose;

  // Statistics
  longint unsigned transfers;
  longint unsigned aborted;
  int unsigned max_wait;

  initial begin
    paddr = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    default_prot = 3'b001;
    max_gap = 2;
    verbose = 1'b0;
    transfers = 0;
    aborted = 0;
    max_wait = 0;
  end

  // Request to the transfer engine
  bit request;
  bit request_chain;
  logic request_write;
  logic [APB_ADDR_W-1:0] request_addr;
  logic [APB_DATA_W-1:0] request_wdata;
  logic [APB_STRB_W-1:0] request_strb;
  logic [2:0] request_prot;
  logic [APB_DATA_W-1:0] response_data;
  logic response_error;
  bit response_completed;
  longint unsigned cycle_count;

  initial begin
    request = 1'b0;
    cycle_count = 0;
  end

  always @(posedge clk) cycle_count <= cycle_count + 1;

  // Run every transfer in one process, so that callers stay small
  always begin : engine
    int unsigned waited;
    wait (request);

    // Drive the setup phase
    paddr = request_addr;
    pwrite = request_write;
    pwdata = request_write ? request_wdata : $urandom();
    pstrb = request_write ? request_strb : '0;
    pprot = request_prot;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);

    // Drive the access phase and wait for ready
    penable = 1'b1;
    waited = 0;
    response_completed = 1'b0;
    #1;
    while (rst_n && !pready && waited < READY_TIMEOUT) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (waited > max_wait) max_wait = waited;
    response_data  = prdata;
    response_error = pslverr;
    if (!rst_n) begin
      aborted++;
    end else if (!pready) begin
      report_error($sformatf("apb: no pready after %0d wait states at 0x%04h", waited, request_addr
                   ));
    end else begin
      response_completed = 1'b1;
      transfers++;
    end
    if (verbose) begin
      $display("apb: %s 0x%04h data 0x%08h err %0b waits %0d", request_write ? "write" : "read",
               request_addr, request_write ? request_wdata : response_data, response_error, waited);
    end

    // Go idle unless another transfer follows at once
    @(negedge clk);
    if (!request_chain || !response_completed) begin
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      pstrb = '0;
      if (!request_chain) repeat ($urandom_range(max_gap, 0)) @(negedge clk);
    end
    request = 1'b0;
  end

  // Run one transfer, starting in the calling negedge
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                          input logic [2:0] prot, output logic [APB_DATA_W-1:0] rdata,
                          output logic error, output bit completed, input bit chain = 1'b0);
    request_write = write;
    request_addr = addr;
    request_wdata = wdata;
    request_strb = strb;
    request_prot = prot;
    request_chain = chain;
    request = 1'b1;
    wait (!request);
    rdata = response_data;
    error = response_error;
    completed = response_completed;
  endtask

  // Read a list of registers back to back, noting the first access cycle of each
  task automatic read_burst(input logic [APB_ADDR_W-1:0] addrs[],
                            output logic [APB_DATA_W-1:0] data[],
                            output longint unsigned sampled[]);
    logic error;
    bit   completed;
    data = new[addrs.size()];
    sampled = new[addrs.size()];
    foreach (addrs[i]) begin
      sampled[i] = cycle_count + 1;
      transfer(1'b0, addrs[i], '0, '0, default_prot, data[i], error, completed,
               i + 1 < addrs.size());
      if (!completed) break;
      if (error) report_error($sformatf("apb: burst read 0x%04h pslverr", addrs[i]));
    end
  endtask

  // Write a register and check the response
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    bit completed;
    transfer(1'b1, addr, data, '1, default_prot, rdata, error, completed);
    if (completed && error != expect_error) begin
      report_error(
          $sformatf(
          "apb: write 0x%04h = 0x%08h pslverr %0b, expected %0b", addr, data, error, expect_error));
    end
  endtask

  // Write with chosen strobes and protection
  task automatic write_masked(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                              input logic [APB_STRB_W-1:0] strb, input logic [2:0] prot,
                              input bit expect_error = 1'b0);
    logic [APB_DATA_W-1:0] rdata;
    logic error;
    bit completed;
    transfer(1'b1, addr, data, strb, prot, rdata, error, completed);
    if (completed && error != expect_error) begin
      report_error($sformatf(
                   "apb: write 0x%04h = 0x%08h strobes %b prot %b pslverr %0b, expected %0b",
                   addr,
                   data,
                   strb,
                   prot,
                   error,
                   expect_error
                   ));
    end
  endtask

  // Read a register and check the response
  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      input bit expect_error = 1'b0);
    logic error;
    bit   completed;
    transfer(1'b0, addr, '0, '0, default_prot, data, error, completed);
    if (completed && error != expect_error) begin
      report_error($sformatf("apb: read 0x%04h pslverr %0b, expected %0b", addr, error, expect_error
                   ));
    end
  endtask

  // Read a register and compare it with a value under a mask
  task automatic read_check(input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] expected,
                            input logic [APB_DATA_W-1:0] mask, input string what);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      report_error($sformatf(
                   "apb: %s at 0x%04h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                   what,
                   addr,
                   data,
                   expected,
                   mask
                   ));
    end
  endtask

endmodule

// verilator lint_on WIDTHTRUNC
// verilator lint_on WIDTHEXPAND
