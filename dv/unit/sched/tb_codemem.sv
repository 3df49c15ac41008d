// ============================================================================
// tb_codemem.sv : unit testbench of the code memory arbitration
// ============================================================================

module tb_codemem #(
    parameter int NUM_CLIENTS = 3
);
  timeunit 1ns; timeprecision 1ps;

  import kg_pkg::*;

  localparam int LATENCY = 3;
  localparam int READS_PER_CLIENT = 4000;
  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int ERRORS_SHOWN = 20;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #0.8695 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  kg_if_codemem client[NUM_CLIENTS] ();
  kg_if_codemem load ();

  kg_codemem #(
      .NUM_CLIENTS(NUM_CLIENTS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .client(client),
      .load  (load)
  );

  int errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("[%0d] ERROR %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_codemem: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================

  logic [CODEMEM_W-1:0] memory[CODEMEM_WORDS];
  logic [CODEMEM_WORDS-1:0] loaded = '0;
  int load_percent = 0;
  logic loading = 1'b0;
  int load_writes = 0;
  int load_waits = 0;

  // Load port: at most one write in four cycles
  initial begin
    load.req_valid = 1'b0;
    load.req_write = 1'b1;
    load.req_addr  = '0;
    load.req_wdata = '0;
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (load.req_valid && load.req_ready) begin
        memory[load.req_addr] = load.req_wdata;
        loaded[load.req_addr] = 1'b1;
        load_writes++;
        load.req_valid <= 1'b0;
        repeat (3) @(posedge clk);
      end else if (load.req_valid) begin
        load_waits++;
      end else if (loading || $urandom_range(0, 99) < load_percent) begin
        load.req_valid <= 1'b1;
        load.req_addr  <= loading ? CODEMEM_ADDR_W'(load_writes) : CODEMEM_ADDR_W'($urandom());
        load.req_wdata <= {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
  end

  // ==========================================================================
  // Clients
  // ==========================================================================

  int request_percent = 0;
  int reads_done[NUM_CLIENTS];
  int grants[NUM_CLIENTS];

  for (genvar index = 0; index < NUM_CLIENTS; index++) begin : gen_client
    logic [CODEMEM_W-1:0] expected      [$];
    logic                 expected_known[$];

    initial begin
      client[index].req_valid = 1'b0;
      client[index].req_write = 1'b0;
      client[index].req_addr = '0;
      client[index].req_wdata = '0;
      reads_done[index] = 0;
      grants[index] = 0;
      wait (rst_n);
      forever begin
        @(posedge clk);
        if (client[index].req_valid && client[index].req_ready) begin
          expected.push_back(memory[client[index].req_addr]);
          expected_known.push_back(loaded[client[index].req_addr]);
          grants[index]++;
          client[index].req_valid <= 1'b0;
        end
        if ((!client[index].req_valid || client[index].req_ready) && $urandom_range(
                0, 99
            ) < request_percent) begin
          client[index].req_valid <= 1'b1;
          client[index].req_addr  <= CODEMEM_ADDR_W'($urandom());
        end
      end
    end

    // Responses in order, LATENCY cycles after the request
    logic [LATENCY-1:0] taken_pipe = '0;

    always @(posedge clk) begin
      taken_pipe <= {
        taken_pipe[LATENCY-2:0], rst_n && client[index].req_valid && client[index].req_ready
      };
      if (rst_n && client[index].rsp_valid) begin
        if (!taken_pipe[LATENCY-1]) begin
          fail($sformatf("client %0d response %0d cycles after no request", index, LATENCY));
        end
        if (expected.size() == 0) begin
          fail($sformatf("client %0d response without a request", index));
        end else begin
          logic [CODEMEM_W-1:0] word;
          logic known;
          word  = expected.pop_front();
          known = expected_known.pop_front();
          if (known && client[index].rsp_rdata !== word) begin
            fail($sformatf("client %0d read %h, expected %h", index, client[index].rsp_rdata, word
                 ));
          end
          reads_done[index]++;
        end
      end else if (rst_n && taken_pipe[LATENCY-1]) begin
        fail($sformatf("client %0d response missing", index));
      end
    end
  end

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    int total;
    int least;
    int most;
    repeat (10) @(posedge clk);
    rst_n   = 1'b1;

    // Fill the memory through the load port
    loading = 1'b1;
    wait (load_writes == CODEMEM_WORDS);
    @(posedge clk);
    loading = 1'b0;

    // Every client asking every cycle, with loads
    request_percent = 100;
    load_percent = 30;
    wait (reads_done[0] >= READS_PER_CLIENT);
    request_percent = 40;
    repeat (2000) @(posedge clk);
    request_percent = 0;
    load_percent = 0;
    repeat (20) @(posedge clk);

    total = 0;
    least = grants[0];
    most  = grants[0];
    for (int index = 0; index < NUM_CLIENTS; index++) begin
      total += grants[index];
      if (grants[index] < least) least = grants[index];
      if (grants[index] > most) most = grants[index];
      if (reads_done[index] != grants[index]) begin
        fail($sformatf(
             "client %0d: %0d reads, %0d responses", index, grants[index], reads_done[index]));
      end
    end
    if (most - least > total / (10 * NUM_CLIENTS)) begin
      fail($sformatf("grants uneven: %0d to %0d", least, most));
    end
    $display("tb_codemem: %0d reads, %0d to %0d per client, %0d load writes, %0d load waits",
             total, least, most, load_writes, load_waits);
    if (load_waits != 0) fail("a load waited for a client");
    if (errors == 0) begin
      $display("PASS tb_codemem");
      $finish;
    end else begin
      $display("FAIL tb_codemem: %0d errors", errors);
      $fatal(1, "tb_codemem failed");
    end
  end

endmodule
