// ============================================================================
// tb_acq_engine.sv : acquisition engine with its search path
// ============================================================================

module tb_acq_engine #(
    parameter int     FFT_MAX_POINTS = 16384,
    parameter longint WATCHDOG       = 6000000
);
  import kg_pkg::*;
  import kg_acq_dpi::*;

  `include "tb_acq_ref.svh"

  localparam int SNAPSHOT_SAMPLES = 4 * FFT_MAX_POINTS;
  localparam int LOG2_MAX = $clog2(FFT_MAX_POINTS);
  localparam int ERRORS_SHOWN = 20;

  typedef logic [RECORD_BITS-1:0] record_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     errors = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "tb_acq_engine: watchdog, %0d cycles", cycle);
  end

  function automatic void fail(input string text);
    errors++;
    if (errors <= ERRORS_SHOWN) $error("cycle %0d: %s", cycle, text);
  endfunction

  `include "tb_acq_signals.svh"
  `include "tb_acq_engine_model.svh"

  kg_if_codemem codemem ();

  logic restart = 1'b0;

  // The load stand-in never reports a read error
  assign load_error = 1'b0;

  kg_acq #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      `include "tb_acq_connections.svh"
      .codemem            (codemem)
  );

  // ==========================================================================
  // Quiet sample path
  // ==========================================================================

  assign timebase.restart          = restart;
  assign timebase.open             = 1'b1;
  assign timebase.first_count      = '0;
  assign timebase.count            = '0;
  assign ring.req_ready            = 1'b1;
  assign ring.rsp_valid            = 1'b0;
  assign ring.rsp_data             = '0;
  assign ring_status.valid         = '0;
  assign ring_status.newest        = '0;
  assign ring_status.writing_valid = '0;
  assign ring_status.writing       = '0;
  assign ring_status.complete      = '0;
  assign raw.valid                 = 1'b0;
  assign raw.first                 = 1'b0;
  assign raw.count                 = '0;
  assign raw.l1_i                  = '0;
  assign raw.l1_q                  = '0;
  assign raw.l5                    = '0;

  // ==========================================================================
  // Code memory, DMA load and record sinks
  // ==========================================================================

  // Code memory words are a fixed function of the address, read back in one
  // cycle with a random stall
  logic                 codemem_rsp_valid_q = 1'b0;
  logic [CODEMEM_W-1:0] codemem_rsp_q;
  logic                 codemem_ready_q = 1'b0;

  assign codemem.req_ready = rst_n && codemem_ready_q;
  assign codemem.rsp_valid = codemem_rsp_valid_q;
  assign codemem.rsp_rdata = codemem_rsp_q;

  always @(posedge clk) begin
    codemem_ready_q     <= ($urandom % 4) != 0;
    codemem_rsp_valid_q <= codemem.req_valid && codemem.req_ready && !codemem.req_write;
    for (int part = 0; part < 4; part++) begin
      codemem_rsp_q[32*part+:32] <= mix32({codemem.req_addr, 2'(part)});
    end
  end

  int load_sent;
  int load_words;
  longint unsigned load_address;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_busy           <= 1'b0;
      snapshot_load_valid <= 1'b0;
    end else if (!load_busy) begin
      if (load_start) begin
        load_busy <= 1'b1;
        load_address = load_cfg.address;
        load_words   = load_cfg.words;
        load_sent    = 0;
      end
    end else begin
      if (snapshot_load_valid && snapshot_load_ready) begin
        kgm_acq_load_beat(int'(snapshot_load_word), snapshot_load_data[31:0],
                          snapshot_load_data[63:32], snapshot_load_data[95:64],
                          snapshot_load_data[127:96]);
        snapshot_load_valid <= 1'b0;
        load_sent = load_sent + 1;
      end
      if (load_sent == load_words) begin
        if (!snapshot_load_valid || snapshot_load_ready) load_busy <= 1'b0;
      end else if (!snapshot_load_valid || snapshot_load_ready) begin
        logic [127:0] beat;
        for (int b = 0; b < 16; b++) begin
          beat[8*b+:8] = memory_byte(load_address + longint'(16 * load_sent + b));
          // Keep both components in -7 to +7
          if (beat[8*b+:4] == 4'h8) beat[8*b+:4] = 4'h0;
          if (beat[8*b+4+:4] == 4'h8) beat[8*b+4+:4] = 4'h0;
        end
        snapshot_load_valid <= 1'b1;
        snapshot_load_word  <= 13'(load_cfg.target_word + load_sent);
        snapshot_load_data  <= beat;
      end
    end
  end

  // A sink_room of zero or more takes that many records and then waits, as a
  // ring with one slot more than that which firmware does not read. A
  // negative room takes every record.
  record_t acq_queue         [$];
  bit      sink_stall = 1'b0;
  int      sink_room = -1;

  always @(posedge clk) begin
    if (rst_n && acq_records.valid && acq_records.ready) begin
      acq_queue.push_back(acq_records.data);
      if (sink_room > 0) sink_room--;
    end
    acq_records.ready      <= rst_n && !sink_stall && sink_room != 0;
    snapshot_records.ready <= rst_n;
  end

  // ==========================================================================
  // Jobs
  // ==========================================================================

  task automatic run_job(input int job_code, output record_t final_record, output int bin_count,
                         input int abort_after = 0, input bit use_restart = 1'b0);
    longint  limit = cycle + WATCHDOG / 2;
    bit      found = 1'b0;
    record_t records[$];
    cfg.job = acq_job_e'(job_code);
    @(posedge clk);
    model_start();
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    if (abort_after > 0) begin
      repeat (abort_after) @(posedge clk);
      if (use_restart) restart <= 1'b1;
      else abort_job <= 1'b1;
      @(posedge clk);
      restart   <= 1'b0;
      abort_job <= 1'b0;
    end
    bin_count = 0;
    while (!found) begin
      @(posedge clk);
      while (acq_queue.size() > 0 && !found) begin
        record_t item = acq_queue.pop_front();
        records.push_back(item);
        if (item[3:0] == 4'h8) begin
          if (item[39:32] !== 8'(bin_count)) begin
            fail($sformatf("bin record %0d has Doppler index %0d", bin_count, item[39:32]));
          end
          bin_count++;
        end else begin
          final_record = item;
          found = 1'b1;
        end
      end
      if (cycle > limit) begin
        fail("no final record");
        return;
      end
    end
    while (status.busy) @(posedge clk);
    model_settle($sformatf("job %0d (code %0d)", status.job_number, job_code), records);
  endtask

  // Acquisition ring held full for a while
  task automatic stall_sink(input int delay, input int length);
    repeat (delay) @(posedge clk);
    sink_stall = 1'b1;
    repeat (length) @(posedge clk);
    sink_stall = 1'b0;
  endtask

  `include "tb_acq_engine_hold.svh"

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    record_t final_record;
    int      bin_count;
    real     rate;
    string   test_name;

    if (!$value$plusargs("test=%s", test_name)) test_name = "throughput";
    model_reset();
    cfg = '0;
    for (int entry = 0; entry < DOPPLER_BINS_MAX; entry++) begin
      doppler_list[entry] = 32'(entry * 32'h0010_0000);
    end
    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Snapshot from memory
    cfg.length  = 17'(SNAPSHOT_SAMPLES);
    cfg.address = 40'h10_0000;
    run_job(4, final_record, bin_count);
    if (final_record[23:16] !== 8'd0) fail("snapshot load did not finish");

    // Spectrum of a 1,023-chip memory code, one period per frame
    cfg.size_log2  = 4'(LOG2_MAX);
    cfg.cache_slot = 4'd1;
    cfg.code       = '0;
    cfg.code[0]    = 32'h0000_0004;
    cfg.code[1]    = 32'h0001_03FF;
    cfg.code[6]    = 32'h0000_0000;
    run_job(2, final_record, bin_count);
    if (final_record[3:0] !== 4'hC || final_record[23:16] > 8'd3) begin
      fail($sformatf(
           "spectrum build ended with kind %0h status %0d", final_record[3:0], final_record[23:16]
           ));
    end

    if (test_name == "abort") begin
      // Abort a search in the middle of a frame, and a build at a restart
      cfg.blocks = 4'd4;
      cfg.doppler_bins = 6'd41;
      cfg.bin_records = 1'b1;
      run_job(1, final_record, bin_count, 30000);
      if (final_record[3:0] !== 4'h9 || final_record[23:16] !== 8'd2 ||
          final_record[167:32] !== '0) begin
        fail("aborted search record");
      end
      cfg.cache_slot = 4'd0;
      run_job(2, final_record, bin_count, 5000, 1'b1);
      if (final_record[23:16] !== 8'd1) fail("build at a restart");
      cfg.cache_slot = 4'd1;
      cfg.doppler_bins = 6'd3;
      cfg.blocks = 4'd2;
    end else if (test_name == "abort_early") begin
      // Builds of a valid slot stopped within a few cycles of their start
      // leave it without a spectrum, so a search of it is refused.
      cfg.blocks = 4'd1;
      cfg.doppler_bins = 6'd1;
      cfg.bin_records = 1'b0;
      for (int delay = 1; delay <= 6; delay++) begin
        bit use_restart;
        use_restart = (delay % 2) == 0;
        run_job(2, final_record, bin_count);
        if (final_record[23:16] > 8'd3) fail("rebuild of slot 1");
        run_job(2, final_record, bin_count, delay, use_restart);
        if (final_record[23:16] !== (use_restart ? 8'd1 : 8'd2)) begin
          fail($sformatf(
               "build stopped after %0d cycles ended with status %0d", delay, final_record[23:16]));
        end
        run_job(1, final_record, bin_count);
        if (final_record[3:0] !== 4'h9 || final_record[23:16] !== 8'd4) begin
          fail($sformatf(
               "search after a build stopped after %0d cycles: kind %0h status %0d",
               delay,
               final_record[3:0],
               final_record[23:16]
               ));
        end
      end
      run_job(2, final_record, bin_count);
      if (final_record[23:16] > 8'd3) fail("rebuild of slot 1");
      cfg.blocks = 4'd2;
      cfg.doppler_bins = 6'd3;
      cfg.bin_records = 1'b1;
    end else if (test_name == "ring_hold") begin
      test_ring_hold();
    end else if (test_name == "abort_waiting") begin
      test_abort_waiting();
    end else if (test_name == "abort_final_scan") begin
      test_abort_final_scan();
    end else if (test_name == "ring_full") begin
      // One-block bins of 2,048 points, so a bin result comes every frame
      cfg.size_log2  = 4'd11;
      cfg.cache_slot = 4'd2;
      run_job(2, final_record, bin_count);
      if (final_record[23:16] > 8'd3) fail("2,048-point spectrum build");
      cfg.blocks = 4'd1;
      cfg.doppler_bins = 6'd8;
      cfg.bin_records = 1'b1;
    end else begin
      cfg.blocks = 4'd4;
      cfg.doppler_bins = 6'd41;
      cfg.bin_records = 1'b1;
    end

    // Search; its throughput counted by ACQ_CYCLES
    fork
      run_job(1, final_record, bin_count);
      if (test_name == "ring_full") stall_sink(3000, 6000);
    join
    if (final_record[3:0] !== 4'h9 || final_record[23:16] > 8'd3) begin
      fail($sformatf("search ended with kind %0h status %0d", final_record[3:0], final_record[23:16]
           ));
    end
    if (bin_count != cfg.doppler_bins) fail($sformatf("%0d bin records", bin_count));
    rate = real'(int'(cfg.doppler_bins) * int'(cfg.blocks) * (1 << cfg.size_log2)) /
        real'(status.cycles);
    $display(
        "tb_acq_engine: %0d bins, %0d points, %0d blocks: ACQ_CYCLES %0d, %0.3f samples a cycle",
        cfg.doppler_bins, 1 << cfg.size_log2, cfg.blocks, status.cycles, rate);
    if (test_name == "throughput" && rate < 1.8) begin
      fail($sformatf("search throughput %0.3f below the 1.8 target", rate));
    end

    repeat (20) @(posedge clk);
    $display("tb_acq_engine: %0d jobs, %0d records compared with the model", model_jobs,
             model_records);
    if (errors == 0) begin
      $display("tb_acq_engine PASS (%s)", test_name);
      $finish;
    end else begin
      $fatal(1, "tb_acq_engine FAIL (%s): %0d errors", test_name, errors);
    end
  end

endmodule
