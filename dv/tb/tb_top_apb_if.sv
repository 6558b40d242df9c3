// APB4 master for the top-level testbench

interface tb_top_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  import tb_top_pkg::*;

  logic        [11:0] paddr;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;

  int unsigned        wait_limit = 1300;
  time                idle_since = 0;
  int unsigned        transfers = 0;

  // Release the bus
  task automatic release_bus();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
  endtask

  // Request to the driver process
  bit                 request_valid = 1'b0;
  bit                 request_write;
  logic        [11:0] request_addr;
  logic        [31:0] request_data;
  logic        [ 3:0] request_strb;
  apb_result_t        request_result;

  // Run one transfer through the driver. A reset or the wait limit abandons it.
  // Every call goes through one driver process, which keeps the call sites small.
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output apb_result_t result);
    request_write = write;
    request_addr  = addr;
    request_data  = wdata;
    request_strb  = strb;
    request_valid = 1'b1;
    wait (!request_valid);
    result = request_result;
  endtask

  // Drive the requested transfers. Inputs change at the falling edge, and pready is
  // read just after it, which is the value the block presents at the next rising edge.
  initial begin
    release_bus();
    forever begin
      apb_result_t result;
      wait (request_valid);
      result.done = 1'b0;
      result.rdata = 'x;
      result.slverr = 'x;
      result.waits = 0;
      result.ready_at = -1;
      if ($time != idle_since) @(negedge clk_i);

      // Setup phase
      paddr   = request_addr;
      pwrite  = request_write;
      pwdata  = request_write ? request_data : 32'($urandom);
      pstrb   = request_write ? request_strb : 4'h0;
      pprot   = 3'($urandom);
      psel    = 1'b1;
      penable = 1'b0;
      @(negedge clk_i);

      // Access phase
      penable = 1'b1;
      #1;
      while (pready !== 1'b1) begin
        if (!rst_ni || result.waits >= wait_limit) break;
        @(negedge clk_i);
        #1;
        result.waits++;
      end
      if (rst_ni && pready === 1'b1) begin
        result.done     = 1'b1;
        result.ready_at = cycle;
        result.rdata    = prdata;
        result.slverr   = pslverr;
        transfers++;
      end

      // Return to idle after the completing edge
      @(negedge clk_i);
      release_bus();
      idle_since     = $time;
      request_result = result;
      request_valid  = 1'b0;
    end
  end

  // Stand at the falling edge inside a clock, so that the next transfer has its setup phase there
  task automatic align_to(longint clock);
    while (cycle < clock) @(negedge clk_i);
    check(cycle == clock, $sformatf("APB setup wanted in clock %0d, now %0d", clock, cycle));
    idle_since = $time;
  endtask

  // Write with the expected error response
  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input bit expect_error = 1'b0);
    apb_result_t result;
    transfer(1'b1, addr, data, strb, result);
    check(result.done, $sformatf("write 0x%03h not completed in %0d clocks", addr, wait_limit));
    if (result.done)
      check(result.slverr === expect_error, $sformatf(
            "write 0x%03h pslverr %b, expected %b", addr, result.slverr, expect_error));
  endtask

  // Read with the expected error response
  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      input bit expect_error = 1'b0);
    apb_result_t result;
    transfer(1'b0, addr, 32'h0, 4'h0, result);
    data = result.rdata;
    check(result.done, $sformatf("read 0x%03h not completed in %0d clocks", addr, wait_limit));
    if (result.done)
      check(result.slverr === expect_error, $sformatf(
            "read 0x%03h pslverr %b, expected %b", addr, result.slverr, expect_error));
  endtask

  // Read and compare under a mask
  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF, input string what = "");
    logic [31:0] data;
    read(addr, data);
    check((data & mask) === (expected & mask), $sformatf(
          "read 0x%03h %s: 0x%08h, expected 0x%08h under mask 0x%08h",
          addr,
          what,
          data,
          expected,
          mask
          ));
  endtask

endinterface
