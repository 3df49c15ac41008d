// ============================================================================
// tb_dma.sv : unit testbench of the DMA
// ============================================================================

`timescale 1ns / 1ps

module tb_dma #(
    parameter int RUN_CYCLES = 40000,
    parameter int SHORT_RESET_CYCLES = 0,
    parameter bit FULL_PROBE = 1'b0,
    parameter bit RESIZE_PROBE = 1'b0
);
  import kg_pkg::*;

  localparam int RESET_CYCLES = 10;
  localparam int THROUGHPUT_CYCLES = 3000;
  localparam int THROUGHPUT_SKIP = 300;
  localparam int THROUGHPUT_WINDOW = 1000;
  localparam int SINGLE_RING_START = 1500;  // dump ring alone from here
  localparam real THROUGHPUT_MIN = 1.0;
  localparam int DRAIN_CYCLES = 30000;
  localparam longint WATCHDOG_CYCLES = longint'(RUN_CYCLES) + DRAIN_CYCLES + 5000;
  localparam int IRQ_LATENCY_MAX = 3;
  localparam int PACE_CYCLES = 4;
  localparam int FULL_HOLD_CYCLES = 200;
  localparam int ERRORS_SHOWN = 30;
  localparam int SNAPSHOT_W = SNAPSHOT_BEATS * BEAT_W;
  localparam int RECORD_W = RECORD_BEATS * BEAT_W;
  localparam int SHORT_RESET_GAP = 2000;
  localparam int SHORT_RESET_PAUSE = 4000;
  localparam int FULL_LAG_MAX = 2;
  localparam int FULL_PROBE_CYCLES = 4;
  localparam int RESIZE_GAP = 700;
  localparam int RESIZE_SHOWN = 4;
  localparam int RESIZE_LOG2_MAX = 8;

  localparam longint LOAD_REGION = 64'h30_0000_0000;
  localparam longint LOAD_REGION_BYTES = 64'h1_0000;

  typedef enum int {
    PHASE_RESET,
    PHASE_THROUGHPUT,
    PHASE_RANDOM,
    PHASE_ERRORS,
    PHASE_DRAIN
  } phase_e;

  typedef enum int {
    FIRMWARE_FAST,
    FIRMWARE_SLOW,
    FIRMWARE_STALL
  } firmware_mode_e;

  typedef enum int {
    RESIZE_IDLE,
    RESIZE_DRAIN,
    RESIZE_CHECK
  } resize_state_e;

  typedef enum int {
    SLOT_FREE,
    SLOT_PENDING,
    SLOT_OKAY,
    SLOT_FAILED,
    SLOT_LANDED
  } slot_state_e;

  typedef struct {
    int     ring;
    longint address;
    int     length;
    int     beat;
    int     response;
    int     slot;
    int     seq;
  } write_burst_t;

  typedef struct {
    int     ring;
    int     slot;
    int     seq;
    int     response;
    longint ready_cycle;
  } write_response_t;

  typedef struct {
    longint address;
    int     length;
    longint ready_cycle;
  } read_burst_t;

  typedef struct {
    longint low;
    longint high;
    int     response;
    longint until_cycle;
    bit     for_read;
  } error_window_t;

  typedef struct {
    int                    seq;
    logic [SNAPSHOT_W-1:0] data;
  } record_t;

  // ==========================================================================
  // Clock, interfaces and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.87 clk = !clk;

  kg_if_axi axi ();
  kg_if_record #(.BEATS(RECORD_BEATS)) dump_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) measure_records ();
  kg_if_record #(.BEATS(RECORD_BEATS)) acq_records ();
  kg_if_record #(.BEATS(SNAPSHOT_BEATS)) snapshot_records ();
  kg_if_codemem codemem ();

  ring_cfg_t    [ RINGS-1:0]                 ring_cfg;
  ring_status_t [ RINGS-1:0]                 ring_status;
  logic         [ RINGS-1:0]                 ring_progress;
  logic         [ RINGS-1:0]                 ring_error;
  logic         [ RINGS-1:0]                 ring_irq_clear;
  load_cfg_t                                 load_cfg;
  logic                                      load_start;
  logic                                      load_busy;
  logic                                      load_error;
  logic                                      snapshot_load_valid;
  logic                                      snapshot_load_ready;
  logic         [      12:0]                 snapshot_load_word;
  logic         [BEAT_W-1:0]                 snapshot_load_data;

  logic         [ RINGS-1:0]                 source_valid;
  logic         [ RINGS-1:0]                 source_ready;
  logic         [ RINGS-1:0][SNAPSHOT_W-1:0] source_data;

  assign dump_records.valid = source_valid[RING_DUMP];
  assign dump_records.data = source_data[RING_DUMP][RECORD_W-1:0];
  assign measure_records.valid = source_valid[RING_MEASURE];
  assign measure_records.data = source_data[RING_MEASURE][RECORD_W-1:0];
  assign acq_records.valid = source_valid[RING_ACQ];
  assign acq_records.data = source_data[RING_ACQ][RECORD_W-1:0];
  assign snapshot_records.valid = source_valid[RING_SNAPSHOT];
  assign snapshot_records.data = source_data[RING_SNAPSHOT];
  assign source_ready = {
    snapshot_records.ready, acq_records.ready, measure_records.ready, dump_records.ready
  };

  assign codemem.rsp_valid = 1'b0;
  assign codemem.rsp_rdata = '0;

  kg_dma dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .axi                (axi),
      .dump_records       (dump_records),
      .measure_records    (measure_records),
      .acq_records        (acq_records),
      .snapshot_records   (snapshot_records),
      .ring_cfg           (ring_cfg),
      .ring_status        (ring_status),
      .ring_progress      (ring_progress),
      .ring_error         (ring_error),
      .ring_irq_clear     (ring_irq_clear),
      .load_cfg           (load_cfg),
      .load_start         (load_start),
      .load_busy          (load_busy),
      .load_error         (load_error),
      .codemem_load       (codemem),
      .snapshot_load_valid(snapshot_load_valid),
      .snapshot_load_ready(snapshot_load_ready),
      .snapshot_load_word (snapshot_load_word),
      .snapshot_load_data (snapshot_load_data)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  longint cycle = 0;
  int     errors = 0;
  phase_e phase = PHASE_RESET;
  longint phase_start = 0;
  bit     finished = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $error("tb_dma: cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic int record_beats(input int ring);
    return (ring == int'(RING_SNAPSHOT)) ? SNAPSHOT_BEATS : RECORD_BEATS;
  endfunction

  function automatic int record_log2(input int ring);
    return $clog2(record_beats(ring) * BEAT_BYTES);
  endfunction

  // Ring layout
  longint ring_base     [RINGS];
  int     ring_size_log2[RINGS];
  int     irq_count     [RINGS];
  int     irq_timeout   [RINGS];

  function automatic longint ring_bytes(input int ring);
    return longint'(1) << ring_size_log2[ring];
  endfunction

  function automatic int ring_slots(input int ring);
    return int'(ring_bytes(ring) >> record_log2(ring));
  endfunction

  function automatic int ring_of(input longint address);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (address >= ring_base[ring] && address < ring_base[ring] + ring_bytes(ring)) begin
        return ring;
      end
    end
    return -1;
  endfunction

  // Memory of 16-byte words
  logic [BEAT_W-1:0] memory[longint];

  function automatic logic [BEAT_W-1:0] memory_word(input longint address);
    longint key = address >>> 4;
    if (!memory.exists(key)) begin
      return '0;
    end
    return memory[key];
  endfunction

  // Subordinate model
  write_burst_t aw_queue[$];
  logic [BEAT_W:0] w_pending[$];
  write_response_t b_queue[RINGS][$];
  read_burst_t ar_queue[2][$];
  error_window_t windows[$];
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int ar_ready_percent = 100;
  int b_latency_max = 8;
  int r_latency_max = 8;
  int r_gap_percent = 0;
  bit r_active = 1'b0;
  int r_id = 0;
  int r_beat = 0;
  read_burst_t r_burst;

  // Ring model
  int ring_failed[RINGS];  // error seen, ring discarding
  longint rearm_cycle[RINGS];
  longint error_cycle[RINGS];
  int error_response[RINGS];
  bit error_pulse_seen[RINGS];
  longint disable_cycle[RINGS];
  longint reenable_cycle[RINGS];
  bit firmware_disabled[RINGS];
  record_t expected[RINGS][$];
  int next_seq[RINGS];
  int run_start_seq[RINGS];
  int discards[RINGS];
  int discards_before[RINGS];
  int accepted[RINGS];
  int landed[RINGS];
  int slot_state[RINGS][int];
  int slot_seq[RINGS][int];
  longint read_offset[RINGS];
  longint write_offset[RINGS];
  firmware_mode_e firmware_mode[RINGS];
  longint stall_until[RINGS];
  longint enable_until[RINGS];
  int full_run[RINGS];
  int source_percent[RINGS];

  // Interrupt model
  bit irq_raised[RINGS];
  int irq_records[RINGS];
  longint irq_first[RINGS];
  longint irq_due[RINGS];
  longint irq_clear_at[RINGS];
  longint irq_clear_effective[RINGS];
  int irq_pulses[RINGS];

  // Load model
  bit load_expected = 1'b0;
  bit load_to_snapshot;
  longint load_address;
  int load_words;
  int load_target;
  int load_good_words;
  int load_written;
  int load_errors_seen;
  bit load_fails;
  longint load_started_cycle;
  longint last_codemem_write = -100;
  int load_count = 0;
  int load_error_count = 0;
  bit load_start_next = 1'b0;

  // Reset test
  longint reset_release_cycle = -1;
  bit mid_reset_done = 1'b0;
  longint mid_reset_cycle;
  bit first_access_checked = 1'b0;
  bit short_reset_done = 1'b0;
  longint short_reset_end;
  bit sources_paused = 1'b0;

  // FULL checks
  int full_mismatch[RINGS];
  bit full_model_q[RINGS][2];
  int full_probe_ring = -1;
  longint full_probe_error[RINGS];
  longint full_probe_cycle;
  int full_probes = 0;

  // Size changes of a disabled, empty ring
  resize_state_e resize_state = RESIZE_IDLE;
  int resize_ring = -1;
  longint resize_cycle = 0;
  longint resize_write = 0;
  int resize_probes = 0;
  bit resize_shrunk = 1'b0;
  bit resize_chain = 1'b0;
  int resize_wrapped = 0;

  // Counters for the summary
  longint w_beats_window = 0;
  longint w_beats_single = 0;
  real throughput_single = 0.0;
  int writes_open = 0;
  int reads_open = 0;
  int writes_open_max = 0;
  int reads_open_max = 0;
  int error_events = 0;
  int full_cycles = 0;
  int disable_events = 0;
  real throughput = 0.0;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  function automatic logic [SNAPSHOT_W-1:0] random_record(input int ring, input int seq);
    logic [SNAPSHOT_W-1:0] data;
    for (int word = 0; word < SNAPSHOT_W / 32; word++) begin
      data[32*word+:32] = $urandom;
    end
    if (ring != int'(RING_SNAPSHOT)) begin
      data[SNAPSHOT_W-1:RECORD_W] = '0;
    end
    data[31:0]  = 32'(seq);
    data[39:32] = 8'(ring);
    return data;
  endfunction

  task automatic drive_ring_cfg(input int ring);
    ring_cfg[ring].base        <= AXI_ADDR_W'(ring_base[ring]);
    ring_cfg[ring].size_log2   <= 5'(ring_size_log2[ring]);
    ring_cfg[ring].irq_count   <= 16'(irq_count[ring]);
    ring_cfg[ring].irq_timeout <= 24'(irq_timeout[ring]);
  endtask

  task automatic reset_models();
    aw_queue.delete();
    w_pending.delete();
    for (int ring = 0; ring < RINGS; ring++) begin
      b_queue[ring].delete();
      expected[ring].delete();
      slot_state[ring].delete();
      slot_seq[ring].delete();
      ring_failed[ring]       = 0;
      rearm_cycle[ring]       = -1;
      error_cycle[ring]       = -1;
      error_pulse_seen[ring]  = 1'b0;
      disable_cycle[ring]     = -1;
      reenable_cycle[ring]    = -1;
      firmware_disabled[ring] = 1'b0;
      run_start_seq[ring]     = next_seq[ring];
      discards_before[ring] += discards[ring];
      discards[ring]            = 0;
      read_offset[ring]         = 0;
      write_offset[ring]        = 0;
      irq_raised[ring]          = 1'b0;
      irq_records[ring]         = 0;
      irq_first[ring]           = -1;
      irq_due[ring]             = -1;
      irq_clear_at[ring]        = -1;
      irq_clear_effective[ring] = -1;
      full_mismatch[ring]       = 0;
      full_model_q[ring]        = '{default: 1'b0};
      full_probe_error[ring]    = -1;
    end
    full_probe_ring = -1;
    resize_state    = RESIZE_IDLE;
    resize_ring     = -1;
    resize_chain    = 1'b0;
    for (int id = 0; id < 2; id++) begin
      ar_queue[id].delete();
    end
    windows.delete();
    r_active      = 1'b0;
    load_expected = 1'b0;
  endtask

  initial begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_size_log2[ring] = record_log2(ring) + $urandom_range(7, 3);
      ring_base[ring] = (ring == int'(RING_SNAPSHOT)) ? 64'hFF_F000_0000
          : 64'hA5_0000_0000 + (longint'(ring) << 28);
      case ($urandom_range(
          3, 0
      ))
        0: irq_count[ring] = 0;
        1: irq_count[ring] = 1;
        2: irq_count[ring] = 3;
        default: irq_count[ring] = 8;
      endcase
      irq_timeout[ring]     = ($urandom_range(1, 0) == 1) ? $urandom_range(600, 40) : 0;
      next_seq[ring]        = 0;
      accepted[ring]        = 0;
      discards[ring]        = 0;
      discards_before[ring] = 0;
      landed[ring]          = 0;
      irq_pulses[ring]      = 0;
      firmware_mode[ring]   = FIRMWARE_FAST;
      stall_until[ring]     = 0;
      full_run[ring]        = 0;
      source_percent[ring]  = 100;
      ring_cfg[ring]        = '0;
      ring_cfg[ring].enable = 1'b1;
      source_data[ring]     = random_record(ring, 0);
    end
    source_valid        = '0;
    ring_irq_clear      = '0;
    load_cfg            = '0;
    load_start          = 1'b0;
    codemem.req_ready   = 1'b1;
    snapshot_load_ready = 1'b1;
    axi.awready         = 1'b0;
    axi.wready          = 1'b0;
    axi.bvalid          = 1'b0;
    axi.bid             = '0;
    axi.bresp           = '0;
    axi.arready         = 1'b0;
    axi.rvalid          = 1'b0;
    axi.rid             = '0;
    axi.rdata           = '0;
    axi.rresp           = '0;
    axi.rlast           = 1'b0;
    reset_models();
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_cfg[ring].base        = AXI_ADDR_W'(ring_base[ring]);
      ring_cfg[ring].size_log2   = 5'(ring_size_log2[ring]);
      ring_cfg[ring].irq_count   = 16'(irq_count[ring]);
      ring_cfg[ring].irq_timeout = 24'(irq_timeout[ring]);
    end
  end

  // ==========================================================================
  // Subordinate: write channels
  // ==========================================================================

  function automatic int window_response(input longint low, input longint high, input bit for_read);
    foreach (windows[index]) begin
      if (windows[index].for_read == for_read && windows[index].until_cycle >= cycle
          && low < windows[index].high && high > windows[index].low) begin
        return windows[index].response;
      end
    end
    return int'(RESP_OKAY);
  endfunction

  task automatic subordinate_writes(input bit in_reset);
    write_burst_t               burst;
    write_response_t            response;
    int                         ring;
    longint                     offset;
    logic            [BEAT_W:0] beat;

    // A manager in reset abandons its bursts, so the interconnect forgets them.
    if (in_reset) begin
      write_burst_t kept[$];
      foreach (aw_queue[index]) begin
        if (aw_queue[index].beat == aw_queue[index].length) begin
          kept.push_back(aw_queue[index]);
        end
      end
      aw_queue = kept;
      w_pending.delete();
    end

    // Address
    if (axi.awvalid && axi.awready && !in_reset) begin
      if (axi.awsize != 3'd4 || axi.awburst != 2'b01 || axi.awlen > 8'd15 || axi.awaddr[3:0] != 0
          || axi.awaddr[11:0] + 16 * (axi.awlen + 1) > 4096) begin
        fail($sformatf(
             "AW at %h with length %0d, size %0d, burst %0d",
             axi.awaddr,
             axi.awlen,
             axi.awsize,
             axi.awburst
             ));
      end
      burst.ring    = int'(axi.awid);
      burst.address = longint'(axi.awaddr);
      burst.length  = int'(axi.awlen) + 1;
      burst.beat    = 0;
      burst.seq     = -1;
      ring          = ring_of(burst.address);
      if (ring != burst.ring) begin
        fail($sformatf("AW ID %0d at %h outside its ring", burst.ring, burst.address));
        ring = burst.ring;
      end
      offset     = burst.address - ring_base[ring];
      burst.slot = int'(offset >> record_log2(ring));
      if (burst.length != record_beats(ring)) begin
        fail($sformatf("ring %0d burst of %0d beats", ring, burst.length));
      end
      if (slot_state[ring].exists(burst.slot) && slot_state[ring][burst.slot] == SLOT_LANDED) begin
        fail($sformatf("ring %0d slot %0d overwritten before firmware read it", ring, burst.slot));
      end
      slot_state[ring][burst.slot] = SLOT_PENDING;
      burst.response = window_response(burst.address, burst.address + 16 * burst.length, 1'b0);
      aw_queue.push_back(burst);
    end

    // Data, which may come ahead of its address
    if (axi.wvalid && axi.wready && !in_reset) begin
      w_pending.push_back({axi.wlast, axi.wdata});
    end
    while (w_pending.size() != 0 && aw_queue.size() != 0) begin
      beat = w_pending.pop_front();
      begin
        if (aw_queue[0].beat == 0) begin
          aw_queue[0].seq = int'(beat[31:0]);
          if (int'(beat[39:32]) != aw_queue[0].ring) begin
            fail($sformatf(
                 "ring %0d burst carries a record of ring %0d", aw_queue[0].ring, beat[39:32]));
          end
        end
        if (aw_queue[0].response == int'(RESP_OKAY)) begin
          memory[(aw_queue[0].address>>>4)+aw_queue[0].beat] = beat[BEAT_W-1:0];
        end
        if (beat[BEAT_W] != (aw_queue[0].beat == aw_queue[0].length - 1)) begin
          fail($sformatf(
               "wlast %0b on beat %0d of %0d", beat[BEAT_W], aw_queue[0].beat, aw_queue[0].length));
        end
        aw_queue[0].beat++;
        if (beat[BEAT_W] || aw_queue[0].beat == aw_queue[0].length) begin
          burst = aw_queue.pop_front();
          response.ring = burst.ring;
          response.slot = burst.slot;
          response.seq = burst.seq;
          response.response = burst.response;
          response.ready_cycle = in_reset ? cycle : cycle + $urandom_range(b_latency_max, 1);
          slot_seq[burst.ring][burst.slot] = burst.seq;
          b_queue[burst.ring].push_back(response);
        end
      end
    end
  endtask

  // Responses of different IDs leave in random order, one ID's in order.
  task automatic subordinate_responses(input bit in_reset);
    int candidates[$];
    int id;
    write_response_t response;

    if (axi.bvalid && axi.bready) begin
      response = b_queue[int'(axi.bid)].pop_front();
      if (!in_reset) begin
        ring_response(response);
      end
    end

    if (!axi.bvalid || axi.bready) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (b_queue[ring].size() != 0 && b_queue[ring][0].ready_cycle <= cycle) begin
          candidates.push_back(ring);
        end
      end
      if (candidates.size() != 0 && (in_reset || $urandom_range(99, 0) < 80)) begin
        id = candidates[$urandom_range(candidates.size()-1, 0)];
        axi.bvalid <= 1'b1;
        axi.bid    <= AXI_ID_W'(id);
        axi.bresp  <= 2'(b_queue[id][0].response);
      end else begin
        axi.bvalid <= 1'b0;
        axi.bid    <= AXI_ID_W'($urandom_range(15, 0));
        axi.bresp  <= 2'($urandom_range(3, 0));
      end
    end
  endtask

  // ==========================================================================
  // Subordinate: read channels
  // ==========================================================================

  task automatic subordinate_reads(input bit in_reset);
    read_burst_t burst;
    int          candidates[$];
    longint      address;
    int          response;

    if (axi.arvalid && axi.arready) begin
      if (axi.arsize != 3'd4 || axi.arburst != 2'b01 || axi.arlen > 8'd15 || axi.araddr[3:0] != 0
          || axi.araddr[11:0] + 16 * (axi.arlen + 1) > 4096) begin
        fail($sformatf(
             "AR at %h with length %0d, size %0d, burst %0d",
             axi.araddr,
             axi.arlen,
             axi.arsize,
             axi.arburst
             ));
      end
      burst.address     = longint'(axi.araddr);
      burst.length      = int'(axi.arlen) + 1;
      burst.ready_cycle = cycle + $urandom_range(r_latency_max, 1);
      if (axi.arid > 1) begin
        fail($sformatf("read ID %0d", axi.arid));
      end else if (!load_expected) begin
        fail("read issued with no load running");
      end else begin
        if (int'(axi.arid) != int'(load_to_snapshot)) begin
          fail($sformatf(
               "read ID %0d for a load to the %s",
               axi.arid,
               load_to_snapshot ? "snapshot RAM" : "code memory"
               ));
        end
        ar_queue[int'(axi.arid)].push_back(burst);
      end
    end

    if (axi.rvalid && axi.rready) begin
      r_beat++;
      if (axi.rlast) begin
        r_active = 1'b0;
        void'(ar_queue[r_id].pop_front());
      end
    end

    if (!axi.rvalid || axi.rready) begin
      if (!r_active) begin
        for (int id = 0; id < 2; id++) begin
          if (ar_queue[id].size() != 0 && (in_reset || ar_queue[id][0].ready_cycle <= cycle)) begin
            candidates.push_back(id);
          end
        end
        if (candidates.size() != 0) begin
          r_id     = candidates[$urandom_range(candidates.size()-1, 0)];
          r_burst  = ar_queue[r_id][0];
          r_beat   = 0;
          r_active = 1'b1;
        end
      end
      if (r_active && (in_reset || $urandom_range(99, 0) >= r_gap_percent)) begin
        address  = r_burst.address + 16 * r_beat;
        response = window_response(address, address + 16, 1'b1);
        axi.rvalid <= 1'b1;
        axi.rid    <= AXI_ID_W'(r_id);
        axi.rdata  <= memory_word(address);
        axi.rresp  <= 2'(response);
        axi.rlast  <= r_beat == r_burst.length - 1;
      end else begin
        axi.rvalid <= 1'b0;
        axi.rdata  <= {4{$urandom}};
        axi.rlast  <= 1'($urandom);
      end
    end
  endtask

  task automatic subordinate_ready(input bit in_reset);
    axi.awready <= !in_reset && ($urandom_range(99, 0) < aw_ready_percent);
    axi.wready  <= !in_reset && ($urandom_range(99, 0) < w_ready_percent);
    axi.arready <= !in_reset && ($urandom_range(99, 0) < ar_ready_percent);
  endtask

  // ==========================================================================
  // Ring model
  // ==========================================================================

  task automatic ring_response(input write_response_t response);
    int ring = response.ring;
    int removed = 0;
    bit failed = response.response[1];

    if (failed) begin
      slot_state[ring][response.slot] = SLOT_FAILED;
    end else if (slot_state[ring][response.slot] == SLOT_PENDING) begin
      slot_state[ring][response.slot] = SLOT_OKAY;
    end

    // Responses to records dropped by an earlier error change nothing
    if (!failed || ring_failed[ring] != 0 || response.seq < run_start_seq[ring]) begin
      return;
    end

    ring_failed[ring]      = 1;
    error_cycle[ring]      = cycle;
    error_response[ring]   = response.response;
    error_pulse_seen[ring] = 1'b0;
    reenable_cycle[ring]   = -1;
    rearm_cycle[ring]      = -1;
    error_events++;
    while (expected[ring].size() != 0 && expected[ring][$].seq >= response.seq) begin
      void'(expected[ring].pop_back());
      removed++;
    end
    if (removed == 0) begin
      fail($sformatf("ring %0d error on record %0d that was not awaited", ring, response.seq));
    end
    discards[ring] += removed;
  endtask

  task automatic ring_sources();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (source_valid[ring] && source_ready[ring]) begin
        accepted[ring]++;
        if (!ring_cfg[ring].enable && ring_failed[ring] == 0) begin
          fail($sformatf("ring %0d took a record while disabled", ring));
        end
        if (ring_failed[ring] == 0 && expected[ring].size() >= ring_slots(ring) - 1) begin
          fail($sformatf("ring %0d took a record with no free slot", ring));
        end
        if (ring_failed[ring] != 0) begin
          discards[ring]++;
        end else begin
          expected[ring].push_back('{seq: next_seq[ring], data: source_data[ring]});
        end
        next_seq[ring]++;
        source_data[ring] <= random_record(ring, next_seq[ring]);
      end

      // Re-enabled one cycle ago, so records from now on land
      if (ring_failed[ring] != 0 && rearm_cycle[ring] == cycle) begin
        ring_failed[ring]   = 0;
        run_start_seq[ring] = next_seq[ring];
      end

      if (phase == PHASE_DRAIN || phase == PHASE_RESET) begin
        source_valid[ring] <= 1'b0;
      end else if (sources_paused && (!source_valid[ring] || source_ready[ring])) begin
        source_valid[ring] <= 1'b0;
      end else if (!source_valid[ring] || source_ready[ring]) begin
        source_valid[ring] <= $urandom_range(99, 0) < source_percent[ring];
      end
    end
  endtask

  // Write pointer: one record at a time, only past an OKAY write
  task automatic ring_pointers();
    longint offset;
    int     slot;
    for (int ring = 0; ring < RINGS; ring++) begin
      offset = longint'(ring_status[ring].write_pointer);
      if (resize_state == RESIZE_CHECK && ring == resize_ring) begin
        continue;
      end
      if (offset != write_offset[ring]) begin
        slot = int'(write_offset[ring] >> record_log2(ring));
        if (offset != ((write_offset[ring] + (longint'(1) << record_log2(
                ring
            ))) & (ring_bytes(
                ring
            ) - 1))) begin
          fail($sformatf("ring %0d write pointer %h after %h", ring, offset, write_offset[ring]));
        end
        if (!slot_state[ring].exists(slot) || slot_state[ring][slot] != SLOT_OKAY) begin
          fail($sformatf(
               "ring %0d write pointer passed slot %0d in state %0d",
               ring,
               slot,
               slot_state[ring].exists(
                   slot
               ) ? slot_state[ring][slot] : -1
               ));
        end
        if (offset == read_offset[ring]) begin
          fail($sformatf("ring %0d write pointer reached the read pointer", ring));
        end
        slot_state[ring][slot] = SLOT_LANDED;
        write_offset[ring] = offset;
        irq_completion(ring);
      end
      if (ring_status[ring].full) begin
        full_cycles++;
      end
    end
  endtask

  // FULL follows the slots held by records accepted and not yet read, two
  // cycles late. A record discarded by an error holds no slot. The model
  // drops the discarded records at the failed response, a cycle or two
  // before the ring enters its error state, so a short mismatch is allowed.
  task automatic ring_full_check();
    bit model_full;
    for (int ring = 0; ring < RINGS; ring++) begin
      model_full = full_model_q[ring][1];
      full_model_q[ring][1] = full_model_q[ring][0];
      full_model_q[ring][0] = expected[ring].size() == ring_slots(ring) - 1;
      if (ring == full_probe_ring || ring_status[ring].full == model_full) begin
        full_mismatch[ring] = 0;
      end else begin
        full_mismatch[ring]++;
        if (full_mismatch[ring] == FULL_LAG_MAX + 1) begin
          fail($sformatf(
               "ring %0d FULL %0b for %0d cycles with %0d of %0d slots held",
               ring,
               ring_status[ring].full,
               full_mismatch[ring],
               expected[ring].size(),
               ring_slots(
                   ring
               )
               ));
        end
      end
    end
  endtask

  // Once in each error state, firmware moves the read pointer to one record
  // after the write pointer, which leaves no slot free, and then back.
  task automatic ring_full_probe();
    longint rewound;
    int     ring = full_probe_ring;

    if (!FULL_PROBE) begin
      return;
    end
    if (ring < 0) begin
      for (int candidate = 0; candidate < RINGS; candidate++) begin
        if (full_probe_ring < 0 && ring_failed[candidate] != 0 && error_pulse_seen[candidate]
            && full_probe_error[candidate] != error_cycle[candidate]
            && !ring_cfg[candidate].enable
            && reenable_cycle[candidate] > cycle + 2 * FULL_PROBE_CYCLES) begin
          full_probe_ring = candidate;
          full_probe_cycle = cycle;
          full_probe_error[candidate] = error_cycle[candidate];
          rewound = (write_offset[candidate] + (longint'(1) << record_log2(candidate))) &
              (ring_bytes(candidate) - 1);
          ring_cfg[candidate].read_pointer <= RING_PTR_W'(rewound);
        end
      end
    end else if (cycle == full_probe_cycle + FULL_PROBE_CYCLES) begin
      if (!ring_status[ring].full) begin
        fail($sformatf("ring %0d FULL clear in the error state with no slot free", ring));
      end
      ring_cfg[ring].read_pointer <= RING_PTR_W'(read_offset[ring]);
    end else if (cycle == full_probe_cycle + 2 * FULL_PROBE_CYCLES) begin
      if (ring_status[ring].full != (expected[ring].size() == ring_slots(ring) - 1)) begin
        fail($sformatf(
             "ring %0d FULL %0b after the read pointer returned", ring, ring_status[ring].full));
      end
      full_probe_ring = -1;
      full_probes++;
    end
  endtask

  // Firmware reads landed records in order and compares them
  task automatic ring_firmware();
    longint                   address;
    record_t                  record;
    logic    [SNAPSHOT_W-1:0] stored;
    int                       slot;
    bit                       take;

    for (int ring = 0; ring < RINGS; ring++) begin

      // Mode changes
      if (phase != PHASE_THROUGHPUT && phase != PHASE_DRAIN && $urandom_range(1999, 0) == 0) begin
        firmware_mode[ring] = firmware_mode_e'($urandom_range(2, 0));
        if (firmware_mode[ring] == FIRMWARE_STALL) begin
          stall_until[ring] = cycle + 6000;
        end
      end
      if (phase == PHASE_DRAIN || phase == PHASE_THROUGHPUT) begin
        firmware_mode[ring] = FIRMWARE_FAST;
      end

      // A stall lasts until the ring has been full for a while
      if (ring_status[ring].full) begin
        full_run[ring]++;
      end else begin
        full_run[ring] = 0;
      end
      if (firmware_mode[ring] == FIRMWARE_STALL
          && (full_run[ring] > FULL_HOLD_CYCLES || cycle >= stall_until[ring])) begin
        firmware_mode[ring] = FIRMWARE_FAST;
      end

      case (firmware_mode[ring])
        FIRMWARE_FAST: take = 1'b1;
        FIRMWARE_SLOW: take = $urandom_range(15, 0) == 0;
        default:       take = 1'b0;
      endcase

      if (take && (ring_cfg[ring].enable || (resize_state == RESIZE_DRAIN && ring == resize_ring))
          && write_offset[ring] != read_offset[ring]) begin
        slot    = int'(read_offset[ring] >> record_log2(ring));
        address = ring_base[ring] + read_offset[ring];
        stored  = '0;
        for (int beat = 0; beat < record_beats(ring); beat++) begin
          stored[BEAT_W*beat+:BEAT_W] = memory_word(address + 16 * beat);
        end
        if (expected[ring].size() == 0) begin
          fail($sformatf("ring %0d record %h landed with none awaited", ring, stored[31:0]));
        end else begin
          record = expected[ring].pop_front();
          if (stored != record.data) begin
            fail($sformatf(
                 "ring %0d slot %0d holds record %0d, expected record %0d",
                 ring,
                 slot,
                 stored[31:0],
                 record.seq
                 ));
          end
        end
        landed[ring]++;
        slot_state[ring][slot] = SLOT_FREE;
        read_offset[ring] = (read_offset[ring] + (longint'(1) << record_log2(ring))) &
            (ring_bytes(ring) - 1);
        ring_cfg[ring].read_pointer <= RING_PTR_W'(read_offset[ring]);
      end
    end
  endtask

  // Error reaction of the register unit and of firmware
  task automatic ring_enables();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_error[ring]) begin
        if (ring_failed[ring] == 0 || error_pulse_seen[ring]) begin
          fail($sformatf("ring %0d error pulse without a new error", ring));
        end
        error_pulse_seen[ring] = 1'b1;
        disable_cycle[ring]    = cycle + $urandom_range(3, 1);
      end

      if (disable_cycle[ring] == cycle) begin
        ring_cfg[ring].enable <= 1'b0;
        if (ring_failed[ring] != 0) begin
          // A quick re-enable meets writes still owed a response
          reenable_cycle[ring] = cycle +
              (($urandom_range(1, 0) == 1) ? $urandom_range(8, 1) : $urandom_range(400, 30));
        end
      end

      if (ring_failed[ring] != 0 && error_cycle[ring] >= 0 && !error_pulse_seen[ring]
          && cycle > error_cycle[ring] + 4) begin
        fail($sformatf("ring %0d error without an error pulse", ring));
        error_pulse_seen[ring] = 1'b1;
        disable_cycle[ring]    = cycle + 1;
      end

      if (reenable_cycle[ring] == cycle) begin
        if (int'(ring_status[ring].error_response) != error_response[ring]) begin
          fail($sformatf(
               "ring %0d error response %0d, expected %0d",
               ring,
               ring_status[ring].error_response,
               error_response[ring]
               ));
        end
        if (ring_status[ring].write_pointer != RING_PTR_W'(write_offset[ring])) begin
          fail($sformatf("ring %0d write pointer moved while failed", ring));
        end
        ring_cfg[ring].enable <= 1'b1;
        rearm_cycle[ring] = cycle + 1;
      end

      // Plain disable without an error. An error meanwhile takes over the
      // re-enable.
      if ((phase == PHASE_RANDOM || phase == PHASE_ERRORS) && ring_failed[ring] == 0
          && !firmware_disabled[ring] && ring_cfg[ring].enable && disable_cycle[ring] < cycle
          && $urandom_range(
              4999, 0
          ) == 0) begin
        firmware_disabled[ring] = 1'b1;
        ring_cfg[ring].enable <= 1'b0;
        disable_events++;
        enable_until[ring] = cycle + $urandom_range(800, 100);
      end
      if (firmware_disabled[ring] && ring_failed[ring] != 0) begin
        firmware_disabled[ring] = 1'b0;
      end
      if (firmware_disabled[ring] && (cycle >= enable_until[ring] || phase == PHASE_DRAIN)) begin
        firmware_disabled[ring] = 1'b0;
        ring_cfg[ring].enable <= 1'b1;
      end
    end
  endtask

  // Firmware disables a ring, reads it empty and writes a new size, smaller
  // and larger in turn. RING_WRITE must then hold the old write pointer
  // modulo the new size, and records carry on from there. Some smaller
  // sizes are followed at once by the largest, with no record between.
  task automatic ring_resize_probe();
    int     ring;
    int     old_log2;
    int     new_log2;
    longint expected_write;

    if (!RESIZE_PROBE) begin
      return;
    end
    ring = resize_ring;
    case (resize_state)
      RESIZE_IDLE: begin
        if (phase == PHASE_RANDOM && (cycle - phase_start) % RESIZE_GAP == RESIZE_GAP - 1) begin
          ring = resize_probes % RINGS;
          if (ring_failed[ring] == 0 && !firmware_disabled[ring] && ring_cfg[ring].enable) begin
            resize_ring             = ring;
            resize_state            = RESIZE_DRAIN;
            firmware_disabled[ring] = 1'b1;
            enable_until[ring]      = cycle + 64'd1_000_000;
            ring_cfg[ring].enable <= 1'b0;
          end
        end
      end
      RESIZE_DRAIN: begin
        if (ring_failed[ring] != 0 || !firmware_disabled[ring]) begin
          resize_state = RESIZE_IDLE;
          resize_ring  = -1;
        end else if (expected[ring].size() == 0 && write_offset[ring] == read_offset[ring]
                     && b_queue[ring].size() == 0) begin
          old_log2 = ring_size_log2[ring];
          if (resize_chain && old_log2 < record_log2(ring) + RESIZE_LOG2_MAX) begin
            new_log2 = record_log2(ring) + RESIZE_LOG2_MAX;
          end else if (resize_probes % (2 * RINGS) < RINGS && old_log2 > record_log2(
                  ring
              ) + 1) begin
            new_log2 = $urandom_range(old_log2 - 1, record_log2(ring) + 1);
          end else begin
            new_log2 = $urandom_range(record_log2(ring) + RESIZE_LOG2_MAX, old_log2 + 1);
          end
          expected_write = write_offset[ring] % (longint'(1) << new_log2);
          if (expected_write != write_offset[ring]) begin
            resize_wrapped++;
          end
          if (resize_probes < RESIZE_SHOWN) begin
            $display("tb_dma: ring %0d resized from %0d to %0d bytes with RING_WRITE %h", ring,
                     longint'(1) << old_log2, longint'(1) << new_log2, write_offset[ring]);
          end
          resize_shrunk        = new_log2 < old_log2;
          ring_size_log2[ring] = new_log2;
          ring_cfg[ring].size_log2 <= 5'(new_log2);
          slot_state[ring].delete();
          resize_write       = expected_write;
          write_offset[ring] = expected_write;
          resize_cycle       = cycle;
          resize_state       = RESIZE_CHECK;
        end
      end
      default: begin
        if (cycle == resize_cycle + 4) begin
          if (longint'(ring_status[ring].write_pointer) != resize_write) begin
            fail($sformatf(
                 "ring %0d RING_WRITE %h after the size change, expected %h",
                 ring,
                 ring_status[ring].write_pointer,
                 resize_write
                 ));
          end
          read_offset[ring] = resize_write;
          ring_cfg[ring].read_pointer <= RING_PTR_W'(resize_write);
        end else if (cycle == resize_cycle + 6) begin
          resize_probes++;
          if (!resize_chain && resize_shrunk && resize_probes % 2 == 0) begin
            resize_chain = 1'b1;
            resize_state = RESIZE_DRAIN;
          end else begin
            resize_chain       = 1'b0;
            enable_until[ring] = cycle;
            resize_state       = RESIZE_IDLE;
            resize_ring        = -1;
          end
        end
      end
    endcase
  endtask

  // Errors on chosen address ranges at chosen times
  task automatic inject_errors();
    int ring;
    longint slot_low;
    if (phase != PHASE_ERRORS) begin
      return;
    end
    if ($urandom_range(699, 0) == 0) begin
      ring = $urandom_range(RINGS - 1, 0);
      if ($urandom_range(1, 0) == 0) begin
        windows.push_back('{low: ring_base[ring], high: ring_base[ring] + ring_bytes(ring),
                          response: $urandom_range(1, 0) ? int'(RESP_SLVERR) : int'(RESP_DECERR),
                          until_cycle: cycle + $urandom_range(40, 1), for_read: 1'b0});
      end else begin
        slot_low = ring_base[ring] +
            (longint'($urandom_range(ring_slots(ring) - 1, 0)) << record_log2(ring));
        windows.push_back('{low: slot_low, high: slot_low + (longint'(1) << record_log2(ring)),
                          response: $urandom_range(1, 0) ? int'(RESP_SLVERR) : int'(RESP_DECERR),
                          until_cycle: cycle + $urandom_range(600, 50), for_read: 1'b0});
      end
    end
    while (windows.size() != 0 && windows[0].until_cycle < cycle && !windows[0].for_read) begin
      void'(windows.pop_front());
    end
  endtask

  // ==========================================================================
  // Interrupt coalescing model
  // ==========================================================================

  task automatic irq_completion(input int ring);
    if (!irq_raised[ring]) begin
      irq_records[ring]++;
      if (irq_first[ring] < 0) begin
        irq_first[ring] = cycle;
      end
    end
  endtask

  task automatic irq_check();
    int threshold;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (irq_clear_effective[ring] == cycle) begin
        irq_raised[ring]  = 1'b0;
        irq_records[ring] = 0;
        irq_first[ring]   = -1;
        irq_due[ring]     = -1;
      end

      threshold = (irq_count[ring] == 0) ? 1 : irq_count[ring];
      if (!irq_raised[ring] && irq_due[ring] < 0) begin
        if (irq_records[ring] >= threshold) begin
          irq_due[ring] = cycle;
        end else if (irq_timeout[ring] != 0 && irq_first[ring] >= 0
                     && cycle - irq_first[ring] >= irq_timeout[ring]) begin
          irq_due[ring] = cycle;
        end
      end

      if (ring_progress[ring]) begin
        irq_pulses[ring]++;
        if (irq_raised[ring]) begin
          fail($sformatf("ring %0d interrupt again before it was cleared", ring));
        end else if (irq_due[ring] < 0) begin
          fail($sformatf("ring %0d interrupt with %0d records and none due", ring, irq_records[ring]
               ));
        end
        irq_raised[ring]   = 1'b1;
        irq_clear_at[ring] = cycle + $urandom_range(200, 1);
      end else if (!irq_raised[ring] && irq_due[ring] >= 0
                   && cycle - irq_due[ring] > IRQ_LATENCY_MAX) begin
        fail($sformatf("ring %0d interrupt due at cycle %0d not raised", ring, irq_due[ring]));
        irq_raised[ring]   = 1'b1;
        irq_clear_at[ring] = cycle + 1;
      end

      if (irq_clear_at[ring] == cycle) begin
        ring_irq_clear[ring] <= 1'b1;
        irq_clear_effective[ring] = cycle + 1;
      end else begin
        ring_irq_clear[ring] <= 1'b0;
      end
    end
  endtask

  // ==========================================================================
  // Loads
  // ==========================================================================

  task automatic load_begin(input bit with_error);
    int error_word;
    load_to_snapshot = $urandom_range(1, 0);
    load_words = $urandom_range(300, 1);
    load_address = LOAD_REGION +
        (longint'($urandom_range(int'(LOAD_REGION_BYTES / 16) - 320, 0)) << 4);
    if ($urandom_range(2, 0) == 0) begin
      load_address = LOAD_REGION + 64'h1000 * $urandom_range(8, 1) - 16 * $urandom_range(20, 1);
    end
    load_target = $urandom_range(8191, 0);
    for (int word = 0; word < load_words; word++) begin
      memory[(load_address>>>4)+word] = {$urandom, $urandom, $urandom, $urandom};
    end
    load_fails      = with_error;
    load_good_words = load_words;
    if (with_error) begin
      error_word      = $urandom_range(load_words - 1, 0);
      load_good_words = error_word;
      windows.push_back('{low: load_address + 16 * error_word,
                        high: load_address + 16 * (error_word + $urandom_range(3, 1)),
                        response: $urandom_range(1, 0) ? int'(RESP_SLVERR) : int'(RESP_DECERR),
                        until_cycle: 64'h7FFF_FFFF_FFFF_FFFF, for_read: 1'b1});
    end
    load_written       = 0;
    load_errors_seen   = 0;
    load_expected      = 1'b1;
    load_started_cycle = cycle;
    load_count++;
    load_cfg.address     <= AXI_ADDR_W'(load_address);
    load_cfg.words       <= 14'(load_words);
    load_cfg.target_word <= 13'(load_target);
    load_cfg.to_snapshot <= load_to_snapshot;
    load_start           <= 1'b1;
  endtask

  task automatic load_end();
    if (load_written != load_good_words) begin
      fail($sformatf("load wrote %0d words, expected %0d", load_written, load_good_words));
    end
    if (load_errors_seen != int'(load_fails)) begin
      fail($sformatf("load raised %0d errors, expected %0d", load_errors_seen, load_fails));
    end
    if (load_fails) begin
      load_error_count++;
    end
    load_expected = 1'b0;
    for (int index = windows.size() - 1; index >= 0; index--) begin
      if (windows[index].for_read) begin
        windows.delete(index);
      end
    end
  endtask

  task automatic load_checks();
    longint source;
    int     word;

    load_start <= 1'b0;

    // Target writes
    if (codemem.req_valid && cycle - last_codemem_write < PACE_CYCLES) begin
      fail("code-memory write presented within four cycles of the last one");
    end
    if (codemem.req_valid && codemem.req_ready) begin
      last_codemem_write = cycle;
      if (!load_expected || load_to_snapshot) begin
        fail("code-memory write with no code load");
      end else begin
        source = load_address + 16 * load_written;
        word   = (load_target + load_written) % CODEMEM_WORDS;
        if (!codemem.req_write || int'(codemem.req_addr) != word
            || codemem.req_wdata != memory_word(
                source
            )) begin
          fail($sformatf(
               "code-memory write %0d to word %0d, expected word %0d of source %h",
               load_written,
               codemem.req_addr,
               word,
               source
               ));
        end
        load_written++;
      end
    end
    if (snapshot_load_valid && snapshot_load_ready) begin
      if (!load_expected || !load_to_snapshot) begin
        fail("snapshot write with no snapshot load");
      end else begin
        source = load_address + 16 * load_written;
        word   = (load_target + load_written) % 8192;
        if (int'(snapshot_load_word) != word || snapshot_load_data != memory_word(source)) begin
          fail($sformatf(
               "snapshot write %0d to word %0d, expected word %0d of source %h",
               load_written,
               snapshot_load_word,
               word,
               source
               ));
        end
        load_written++;
      end
    end
    if (load_written > load_good_words) begin
      fail("load wrote past its error or end");
      load_written = load_good_words;
    end
    if (load_error) begin
      load_errors_seen++;
    end

    // Busy
    if (load_expected && cycle == load_started_cycle + 2 && !load_busy) begin
      fail("load_busy not raised after the start");
    end
    if (load_expected && cycle > load_started_cycle + 2 && !load_busy) begin
      load_end();
    end
    if (!load_expected && load_busy) begin
      fail("load_busy with no load");
    end
    if (load_expected && cycle > load_started_cycle + 8000) begin
      fail("load did not finish");
      load_expected = 1'b0;
    end

    // A start while busy is ignored, so it must not disturb the running load
    if (load_expected && load_busy && !load_fails && load_written + 4 < load_good_words
        && $urandom_range(
            499, 0
        ) == 0) begin
      load_cfg.words <= 14'($urandom_range(16383, 1));
      load_start     <= 1'b1;
    end

    if (!load_expected && !load_busy && (phase == PHASE_RANDOM || phase == PHASE_ERRORS)
        && $urandom_range(
            599, 0
        ) == 0) begin
      load_begin(phase == PHASE_ERRORS && $urandom_range(1, 0) == 1);
    end

    codemem.req_ready   <= $urandom_range(99, 0) < 70;
    snapshot_load_ready <= $urandom_range(99, 0) < 80;
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic phase_settings();
    if (phase == PHASE_THROUGHPUT || phase == PHASE_DRAIN) begin
      aw_ready_percent = 100;
      w_ready_percent  = 100;
      ar_ready_percent = 100;
      b_latency_max    = 8;
      r_latency_max    = 8;
      r_gap_percent    = 0;
      for (int ring = 0; ring < RINGS; ring++) begin
        source_percent[ring] = (phase == PHASE_THROUGHPUT && ring != int'(RING_DUMP)
                                && cycle - phase_start >= SINGLE_RING_START) ? 0 : 100;
      end
    end else if ((cycle - phase_start) % 1000 == 0) begin
      aw_ready_percent = $urandom_range(100, 20);
      w_ready_percent = $urandom_range(100, 20);
      ar_ready_percent = $urandom_range(100, 20);
      b_latency_max = ($urandom_range(3, 0) == 0) ? $urandom_range(200, 60) : $urandom_range(60, 1);
      r_latency_max = $urandom_range(40, 1);
      r_gap_percent = $urandom_range(50, 0);
      for (int ring = 0; ring < RINGS; ring++) begin
        source_percent[ring] = $urandom_range(100, 2);
      end
    end
  endtask

  function automatic bit models_idle();
    if (aw_queue.size() != 0 || w_pending.size() != 0 || axi.bvalid || axi.rvalid || r_active) begin
      return 1'b0;
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      if (b_queue[ring].size() != 0) begin
        return 1'b0;
      end
    end
    for (int id = 0; id < 2; id++) begin
      if (ar_queue[id].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit pointers_moved();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_status[ring].write_pointer != '0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit drained();
    if (load_expected || load_busy || !models_idle()) begin
      return 1'b0;
    end
    for (int ring = 0; ring < RINGS; ring++) begin
      if (ring_failed[ring] != 0 || expected[ring].size() != 0 || source_valid[ring]
          || !ring_cfg[ring].enable || irq_raised[ring]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Reset outputs: no valid, responses drained, nothing taken
  task automatic reset_checks();
    if (axi.awvalid || axi.wvalid || axi.arvalid) begin
      fail("AXI valid driven in reset");
    end
    if (!axi.bready || !axi.rready) begin
      fail("bready or rready low in reset");
    end
    if (source_ready != '0) begin
      fail("record taken in reset");
    end
    if (codemem.req_valid || snapshot_load_valid || load_busy || ring_progress != '0
        || ring_error != '0) begin
      fail("load or interrupt output active in reset");
    end
  endtask

  task automatic final_checks();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (int'(ring_status[ring].discarded) != discards[ring]) begin
        fail($sformatf(
             "ring %0d discarded %0d records, expected %0d",
             ring,
             ring_status[ring].discarded,
             discards[ring]
             ));
      end
      if (ring_status[ring].write_pointer != RING_PTR_W'(read_offset[ring])) begin
        fail($sformatf("ring %0d not empty at the end", ring));
      end
    end
    if (throughput < THROUGHPUT_MIN || throughput_single < THROUGHPUT_MIN) begin
      fail($sformatf(
           "W channel busy %.3f (four rings) and %.3f (dump ring) with no backpressure",
           throughput,
           throughput_single
           ));
    end
    if (writes_open_max != OUTSTANDING_MAX || reads_open_max != OUTSTANDING_MAX) begin
      fail($sformatf(
           "at most %0d writes and %0d reads were in flight", writes_open_max, reads_open_max));
    end
    if (load_count == 0 || load_error_count == 0 || error_events == 0 || full_cycles == 0
        || !mid_reset_done || !first_access_checked
        || (SHORT_RESET_CYCLES > 0 && !short_reset_done) || (FULL_PROBE && full_probes == 0)
        || (RESIZE_PROBE && (resize_probes < 2 * RINGS || resize_wrapped == 0))) begin
      fail($sformatf(
           "run too short: %0d loads (%0d failed), %0d ring errors, %0d full cycles, reset %0b, first access %0b, short reset %0b, FULL probes %0d, size changes %0d (%0d wrapped)",
           load_count,
           load_error_count,
           error_events,
           full_cycles,
           mid_reset_done,
           first_access_checked,
           short_reset_done,
           full_probes,
           resize_probes,
           resize_wrapped
           ));
    end
  endtask

  // ==========================================================================
  // Main loop
  // ==========================================================================

  bit in_reset;
  bit reset_hold;

  always @(posedge clk) begin
    cycle++;
    in_reset = !rst_n;

    // Watchdog
    if (cycle > WATCHDOG_CYCLES) begin
      $display(
          "tb_dma: reset %0b, AW %0d, W %0d, B %0d %0d %0d %0d, R %0d %0d active %0b, load %0b busy %0b",
          rst_n, aw_queue.size(), w_pending.size(), b_queue[0].size(), b_queue[1].size(),
          b_queue[2].size(), b_queue[3].size(), ar_queue[0].size(), ar_queue[1].size(), r_active,
          load_expected, load_busy);
      $fatal(1, "tb_dma: watchdog, %0d cycles without finishing (phase %s)", cycle, phase.name());
    end

    if (in_reset && cycle > 2 && !(cycle == mid_reset_cycle)) begin
      reset_checks();
    end

    // Subordinate
    subordinate_writes(in_reset);
    subordinate_responses(in_reset);
    subordinate_reads(in_reset);
    subordinate_ready(in_reset);

    if (!in_reset) begin
      ring_pointers();
      ring_sources();
      ring_enables();
      ring_firmware();
      ring_full_check();
      ring_full_probe();
      ring_resize_probe();
      inject_errors();
      irq_check();
      load_checks();
    end else begin
      source_valid   <= '0;
      ring_irq_clear <= '0;
      load_start     <= 1'b0;
    end

    // Access in the first cycle after reset release
    if (reset_release_cycle >= 0 && cycle == reset_release_cycle + 1) begin
      if (source_ready != '1) begin
        fail($sformatf("records not taken in the first cycle after reset (ready %b)", source_ready
             ));
      end
      first_access_checked = 1'b1;
    end

    // Throughput window
    if (phase == PHASE_THROUGHPUT && axi.wvalid && axi.wready) begin
      if (cycle - phase_start >= THROUGHPUT_SKIP
          && cycle - phase_start < THROUGHPUT_SKIP + THROUGHPUT_WINDOW) begin
        w_beats_window++;
      end
      if (cycle - phase_start >= SINGLE_RING_START + THROUGHPUT_SKIP
          && cycle - phase_start < SINGLE_RING_START + THROUGHPUT_SKIP + THROUGHPUT_WINDOW) begin
        w_beats_single++;
      end
    end

    // Transfers in flight
    if (in_reset) begin
      writes_open = 0;
      reads_open  = 0;
    end else begin
      writes_open += int'(axi.awvalid && axi.awready) - int'(axi.bvalid && axi.bready);
      reads_open += int'(axi.arvalid && axi.arready) - int'(axi.rvalid && axi.rready && axi.rlast);
      writes_open_max = (writes_open > writes_open_max) ? writes_open : writes_open_max;
      reads_open_max  = (reads_open > reads_open_max) ? reads_open : reads_open_max;
      if (writes_open > OUTSTANDING_MAX || reads_open > OUTSTANDING_MAX) begin
        fail($sformatf("%0d writes and %0d reads outstanding", writes_open, reads_open));
      end
    end

    // Phase sequence
    case (phase)
      PHASE_RESET: begin
        if (cycle == RESET_CYCLES) begin
          rst_n <= 1'b1;
          phase = PHASE_THROUGHPUT;
          phase_start = cycle;
        end
      end
      PHASE_THROUGHPUT: begin
        if (cycle - phase_start == THROUGHPUT_CYCLES) begin
          throughput = real'(w_beats_window) / real'(THROUGHPUT_WINDOW);
          throughput_single = real'(w_beats_single) / real'(THROUGHPUT_WINDOW);
          phase = PHASE_RANDOM;
          phase_start = cycle;
        end
      end
      PHASE_RANDOM: begin
        if (cycle - phase_start == (RUN_CYCLES - THROUGHPUT_CYCLES) / 3) begin
          phase = PHASE_ERRORS;
          phase_start = cycle;
          mid_reset_cycle = cycle + $urandom_range((RUN_CYCLES - THROUGHPUT_CYCLES) / 3, 2000);
        end
      end
      PHASE_ERRORS: begin
        if (!mid_reset_done && cycle >= mid_reset_cycle && rst_n
            && ((axi.wvalid && !axi.wlast) || axi.rvalid || cycle > mid_reset_cycle + 2000)) begin
          rst_n <= 1'b0;
          mid_reset_done = 1'b1;
          mid_reset_cycle = cycle + 1;
          reset_hold = 1'b1;
          reset_models_in_reset();
        end
        if (!rst_n && reset_hold && cycle > mid_reset_cycle + 20 && models_idle()) begin
          reset_hold = 1'b0;
          reset_release();
        end

        // A short reset later on, in a cycle with no response owed, because
        // the interconnect has no time to return one before the release.
        // The sources pause when no such cycle comes by itself.
        if (SHORT_RESET_CYCLES > 0 && mid_reset_done && !short_reset_done && rst_n
            && cycle > reset_release_cycle + SHORT_RESET_GAP) begin
          sources_paused = cycle > reset_release_cycle + SHORT_RESET_GAP + SHORT_RESET_PAUSE;
          if (models_idle() && !load_expected && !load_busy && pointers_moved()) begin
            rst_n <= 1'b0;
            short_reset_done = 1'b1;
            sources_paused   = 1'b0;
            short_reset_end  = cycle + SHORT_RESET_CYCLES;
            mid_reset_cycle  = cycle + 1;
            $display("tb_dma: %0d-cycle reset at cycle %0d", SHORT_RESET_CYCLES, cycle);
          end
        end
        if (short_reset_done && !rst_n && !reset_hold && cycle == short_reset_end) begin
          reset_release();
        end
        if (cycle - phase_start >= 2 * (RUN_CYCLES - THROUGHPUT_CYCLES) / 3 && rst_n) begin
          phase = PHASE_DRAIN;
          phase_start = cycle;
        end
      end
      default: begin
        if (drained()) begin
          if (!finished) begin
            finished = 1'b1;
            final_checks();
            report();
          end
        end else if (cycle - phase_start > DRAIN_CYCLES) begin
          fail("drain did not complete");
          finished = 1'b1;
          report();
        end
      end
    endcase

    phase_settings();
  end

  // The interconnect model answers at once what it still owes
  task automatic reset_models_in_reset();
    load_expected = 1'b0;
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int index = 0; index < b_queue[ring].size(); index++) begin
        b_queue[ring][index].ready_cycle = cycle;
      end
    end
  endtask

  task automatic reset_release();
    reset_models();
    rst_n <= 1'b1;
    reset_release_cycle = cycle;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_cfg[ring].enable       <= 1'b1;
      ring_cfg[ring].read_pointer <= '0;
      drive_ring_cfg(ring);
      source_valid[ring] <= 1'b1;
    end
    load_begin(1'b0);
  endtask

  task automatic report();
    int total_landed = 0;
    int total_discarded = 0;
    for (int ring = 0; ring < RINGS; ring++) begin
      total_landed += landed[ring];
      total_discarded += discards_before[ring] + discards[ring];
      $display(
          "tb_dma: ring %0d size %0d B, %0d accepted, %0d landed, %0d discarded, %0d interrupts",
          ring, ring_bytes(ring), accepted[ring], landed[ring],
          discards_before[ring] + discards[ring], irq_pulses[ring]);
    end
    $display(
        "tb_dma: W busy %.3f (four rings) and %.3f (dump ring), at most %0d writes and %0d reads in flight",
        throughput, throughput_single, writes_open_max, reads_open_max);
    $display(
        "tb_dma: %0d ring errors, %0d loads (%0d failed), %0d full-ring cycles, %0d plain disables, %0d FULL probes, %0d size changes (%0d wrapped)",
        error_events, load_count, load_error_count, full_cycles, disable_events, full_probes,
        resize_probes, resize_wrapped);
    if (errors == 0) begin
      $display("tb_dma PASS: %0d records landed, %0d discarded", total_landed, total_discarded);
      $finish;
    end else begin
      $fatal(1, "tb_dma FAIL: %0d errors", errors);
    end
  endtask

endmodule
