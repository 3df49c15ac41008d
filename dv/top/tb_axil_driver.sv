// ============================================================================
// tb_axil_driver.sv : AXI4-Lite firmware access tasks
// ============================================================================

module tb_axil_driver
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   wvalid,
    input  logic                   wready,
    output logic [AXIL_DATA_W-1:0] wdata,
    output logic [            3:0] wstrb,
    input  logic                   bvalid,
    output logic                   bready,
    input  logic [            1:0] bresp,
    output logic                   arvalid,
    input  logic                   arready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    input  logic                   rvalid,
    output logic                   rready,
    input  logic [AXIL_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp
);

  // ==========================================================================
  // Settings and counters
  // ==========================================================================

  int unsigned       valid_delay_max = 2;
  int unsigned       ready_delay_max = 2;
  int unsigned       timeout_cycles = 20000;

  int unsigned       writes = 0;
  int unsigned       reads = 0;
  int unsigned       errors = 0;
  int unsigned       aborted = 0;
  bit                last_ended = 1'b0;

  // One transfer per channel at a time, also across calling processes
  semaphore          write_lock = new(1);
  semaphore          read_lock = new(1);
  bit                write_busy = 1'b0;
  bit                read_busy = 1'b0;

  // A test holds a response back to place a reset in the middle of a transfer
  bit                hold_bready = 1'b0;
  bit                hold_rready = 1'b0;
  bit                write_accepted = 1'b0;
  bit                read_accepted = 1'b0;

  // Where either response is allowed, a test clears check_bresp and reads
  // last_bresp.
  bit                check_bresp = 1'b1;
  logic        [1:0] last_bresp = 2'b00;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  function automatic int unsigned pick(input int unsigned max);
    return (max == 0) ? 0 : $urandom_range(max);
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("axil: %s", message);
  endfunction

  typedef enum int {
    WAIT_AWREADY,
    WAIT_WREADY,
    WAIT_BVALID,
    WAIT_ARREADY,
    WAIT_RVALID
  } wait_e;

  function automatic logic level(input wait_e which);
    case (which)
      WAIT_AWREADY: return awready;
      WAIT_WREADY:  return wready;
      WAIT_BVALID:  return bvalid;
      WAIT_ARREADY: return arready;
      default:      return rvalid;
    endcase
  endfunction

  // Waits for an edge at which the signal was high. A core reset abandons
  // the transfer, because the subordinate drops it without a response.
  task automatic await_handshake(input wait_e which, input string what, output bit ended);
    int unsigned cycles = 0;
    logic seen;

    ended = 1'b0;
    do begin
      @(posedge clk);
      cycles++;
      if (!rst_n) begin
        ended = 1'b1;
        aborted++;
        return;
      end
      if (cycles > timeout_cycles) begin
        ended = 1'b1;
        fail($sformatf("%s not accepted after %0d cycles", what, timeout_cycles));
        return;
      end
      seen = level(which);
    end while (seen !== 1'b1);
  endtask

  // ==========================================================================
  // Write
  // ==========================================================================

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] data,
                       input logic [3:0] strb = 4'hF, input axi_resp_e want_resp = RESP_OKAY);
    bit aw_ended;
    bit w_ended;
    bit b_ended;
    logic [1:0] resp;

    write_lock.get(1);
    write_busy = 1'b1;

    // Address and data, each after its own delay
    fork
      begin
        repeat (pick(valid_delay_max)) @(posedge clk);
        awaddr  <= addr;
        awprot  <= 3'($urandom);
        awvalid <= 1'b1;
        await_handshake(WAIT_AWREADY, $sformatf("write address 0x%04h", addr), aw_ended);
        awvalid <= 1'b0;
        if (aw_ended) @(posedge clk);
      end
      begin
        repeat (pick(valid_delay_max)) @(posedge clk);
        wdata  <= data;
        wstrb  <= strb;
        wvalid <= 1'b1;
        await_handshake(WAIT_WREADY, $sformatf("write data 0x%04h", addr), w_ended);
        wvalid <= 1'b0;
        if (w_ended) @(posedge clk);
      end
    join

    // Response
    b_ended = aw_ended || w_ended;
    write_accepted = !b_ended;
    if (!b_ended) begin
      repeat (pick(ready_delay_max)) @(posedge clk);
      while (hold_bready && rst_n) @(posedge clk);
      bready <= 1'b1;
      await_handshake(WAIT_BVALID, $sformatf("write response 0x%04h", addr), b_ended);
      resp = bresp;
      bready <= 1'b0;
    end

    writes++;
    write_accepted = 1'b0;
    last_bresp = b_ended ? 2'bxx : resp;
    if (!b_ended && check_bresp && resp !== 2'(want_resp)) begin
      fail($sformatf(
           "write 0x%04h = 0x%08h got response %0d, expected %0d", addr, data, resp, want_resp));
    end
    write_busy = 1'b0;
    write_lock.put(1);
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [AXIL_DATA_W-1:0] data,
                      input axi_resp_e want_resp = RESP_OKAY);
    bit ar_ended;
    bit r_ended;
    logic [1:0] resp;

    read_lock.get(1);
    read_busy = 1'b1;

    repeat (pick(valid_delay_max)) @(posedge clk);
    araddr  <= addr;
    arprot  <= 3'($urandom);
    arvalid <= 1'b1;
    await_handshake(WAIT_ARREADY, $sformatf("read address 0x%04h", addr), ar_ended);
    arvalid <= 1'b0;

    // A cut request stays low for a cycle, so the next one is a new transfer
    if (ar_ended) @(posedge clk);

    r_ended = ar_ended;
    read_accepted = !r_ended;
    if (!r_ended) begin
      repeat (pick(ready_delay_max)) @(posedge clk);
      while (hold_rready && rst_n) @(posedge clk);
      rready <= 1'b1;
      await_handshake(WAIT_RVALID, $sformatf("read data 0x%04h", addr), r_ended);
      data = rdata;
      resp = rresp;
      rready <= 1'b0;
    end

    reads++;
    read_accepted = 1'b0;
    last_ended = r_ended;
    if (r_ended) begin
      data = 'x;
    end else if (resp !== 2'(want_resp)) begin
      fail($sformatf("read 0x%04h got response %0d, expected %0d", addr, resp, want_resp));
    end
    read_busy = 1'b0;
    read_lock.put(1);
  endtask

  // Read and compare the bits under `mask`
  task automatic read_expect(
      input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] expected,
      input logic [AXIL_DATA_W-1:0] mask = '1, input axi_resp_e want_resp = RESP_OKAY);
    logic [AXIL_DATA_W-1:0] data;

    read(addr, data, want_resp);
    if (!last_ended && (data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "read 0x%04h = 0x%08h, expected 0x%08h under mask 0x%08h", addr, data, expected, mask));
    end
  endtask

  // Polls until (data & mask) == value, or fails after `polls` reads
  task automatic poll(input logic [AXIL_ADDR_W-1:0] addr, input logic [AXIL_DATA_W-1:0] mask,
                      input logic [AXIL_DATA_W-1:0] value, input int unsigned polls,
                      output logic [AXIL_DATA_W-1:0] data);
    for (int unsigned attempt = 0; attempt < polls; attempt++) begin
      read(addr, data);
      if ((data & mask) === (value & mask)) return;
      repeat (16) @(posedge clk);
    end
    fail($sformatf(
         "0x%04h never reached 0x%08h under mask 0x%08h (last 0x%08h)", addr, value, mask, data));
  endtask

endmodule
