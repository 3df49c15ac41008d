// ============================================================================
// tb_regs.sv : register file testbench
// ============================================================================

module tb_regs
  import kg_pkg::*;
#(
    parameter int NUM_CHANNELS    = DEFAULT_CHANNELS,
    parameter int NUM_ENGINES     = DEFAULT_ENGINES,
    parameter int NUM_LANES       = DEFAULT_LANES,
    parameter int FFT_MAX_POINTS  = DEFAULT_FFT_POINTS,
    parameter int RANDOM_ACCESSES = 3000
);

  localparam int WATCHDOG_CYCLES = 400000;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int          errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_regs: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_regs: watchdog");
  end

  function automatic void fail(input string message);
    errors++;
    $error("tb_regs: %s", message);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  kg_if_axil #(.ADDR_W(AXIL_ADDR_W)) axil ();
  kg_if_command command ();
  kg_if_window #(
      .SELECT_W(CHANNEL_W),
      .WORD_W  (6)
  ) channel_window ();
  kg_if_ring_status ring_status ();

  ingest_cfg_t                                                       ingest_cfg;
  ingest_status_t                                                    ingest_status;
  ingest_event_t                                                     ingest_event;
  dfe_cfg_t                                                          dfe_cfg;
  mitig_cfg_t                                                        mitig_cfg;
  mitig_status_t                                                     mitig_status;
  sched_status_t                                                     sched_status;
  logic                                                              engine_clear;
  logic                                                              overrun_event;
  logic           [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table;
  logic           [ DOPPLER_BINS_MAX-1:0][               31:0]       doppler_list;
  ring_cfg_t      [            RINGS-1:0]                            ring_cfg;
  ring_status_t   [            RINGS-1:0]                            ring_status_in;
  logic           [            RINGS-1:0]                            ring_progress;
  logic           [            RINGS-1:0]                            ring_error;
  logic           [            RINGS-1:0]                            ring_irq_clear;
  load_cfg_t                                                         load_cfg;
  logic                                                              load_start;
  logic                                                              load_busy;
  logic                                                              load_error;
  acq_cfg_t                                                          acq_cfg;
  logic                                                              acq_start;
  logic                                                              acq_abort;
  logic                                                              acq_busy;
  logic           [                  7:0]                            acq_job;
  logic           [                  7:0]                            acq_result;
  logic           [                 31:0]                            acq_cycles;
  logic           [          COUNT_W-1:0]                            acq_first;
  logic                                                              acq_done;
  acq_status_t                                                       acq_status;
  time_cfg_t                                                         time_cfg;
  time_command_t                                                     time_command;
  time_status_t                                                      time_status;
  logic                                                              tic_done;
  logic                                                              event_tag;
  logic                                                              pps_edge;
  logic                                                              irq_ring;
  logic                                                              irq_acq;
  logic                                                              irq_time;
  logic                                                              irq_error;

  kg_regs #(
      .NUM_CHANNELS  (NUM_CHANNELS),
      .NUM_ENGINES   (NUM_ENGINES),
      .NUM_LANES     (NUM_LANES),
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .axil           (axil),
      .ingest_cfg     (ingest_cfg),
      .ingest_status  (ingest_status),
      .ingest_event   (ingest_event),
      .dfe_cfg        (dfe_cfg),
      .mitig_cfg      (mitig_cfg),
      .mitig_status   (mitig_status),
      .ring_status    (ring_status),
      .sched_status   (sched_status),
      .engine_clear   (engine_clear),
      .overrun_event  (overrun_event),
      .command        (command),
      .channel_window (channel_window),
      .bandwidth_table(bandwidth_table),
      .doppler_list   (doppler_list),
      .ring_cfg       (ring_cfg),
      .ring_status_in (ring_status_in),
      .ring_progress  (ring_progress),
      .ring_error     (ring_error),
      .ring_irq_clear (ring_irq_clear),
      .load_cfg       (load_cfg),
      .load_start     (load_start),
      .load_busy      (load_busy),
      .load_error     (load_error),
      .acq_cfg        (acq_cfg),
      .acq_start      (acq_start),
      .acq_abort      (acq_abort),
      .acq_status     (acq_status),
      .acq_done       (acq_done),
      .time_cfg       (time_cfg),
      .time_command   (time_command),
      .time_status    (time_status),
      .tic_done       (tic_done),
      .event_tag      (event_tag),
      .pps_edge       (pps_edge),
      .irq_ring       (irq_ring),
      .irq_acq        (irq_acq),
      .irq_time       (irq_time),
      .irq_error      (irq_error)
  );

  // ==========================================================================
  // Interrupt sources
  // ==========================================================================

  // Bit positions as in INT_STATUS. Bit 9 comes from ring_errors, bit 13
  // from a refused push.
  logic [14:0] source_pulse;
  logic [ 3:0] ring_error_pulse;

  assign ring_progress               = source_pulse[3:0];
  assign acq_done                    = source_pulse[4];

  // Job stand-in
  always_comb begin
    acq_status             = '0;
    acq_status.busy        = acq_busy;
    acq_status.job_number  = acq_job;
    acq_status.result      = acq_status_e'(acq_result);
    acq_status.cycles      = acq_cycles;
    acq_status.first_count = acq_first;
  end
  assign tic_done                    = source_pulse[5];
  assign event_tag                   = source_pulse[6];
  assign pps_edge                    = source_pulse[7];
  assign ingest_event.histogram_done = source_pulse[8];
  assign overrun_event               = source_pulse[10];
  assign ingest_event.clock_lost     = source_pulse[11];
  assign ingest_event.restart        = source_pulse[12];
  assign load_error                  = source_pulse[14];
  assign ring_error                  = ring_error_pulse;

  // ==========================================================================
  // Command queue stub
  // ==========================================================================

  // Refuses every push while queue_full is set. With command_hold set it
  // never answers, to leave a push open across a reset.
  bit          queue_full;
  bit          command_hold;
  bit          command_at_once;
  int          command_ready_percent;
  bit          command_pending;
  bit          command_answer_now;
  int          command_countdown;
  command_t    pushed                 [$];
  int unsigned command_response_cycle;

  always @(negedge clk) begin
    command.rsp_valid   = 1'b0;
    command.rsp_refused = 1'b0;
    command.req_ready   = 1'b0;
    command_answer_now  = 1'b0;
    if (!rst_n) begin
      command_pending = 1'b0;
    end else if (command_pending) begin
      if (command_countdown > 0) begin
        command_countdown--;
      end else if (!command_hold) begin
        command.rsp_valid   = 1'b1;
        command.rsp_refused = queue_full;
        command_pending     = 1'b0;
      end
    end else begin
      command.req_ready = ($urandom_range(99) < command_ready_percent);
      if (command.req_ready && command.req_valid && command_at_once && !command_hold) begin
        command.rsp_valid   = 1'b1;
        command.rsp_refused = queue_full;
        command_answer_now  = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && command.req_valid && command.req_ready) begin
      pushed.push_back(command.req_command);
      if (!command_answer_now) begin
        command_pending   = 1'b1;
        command_countdown = $urandom_range(0, 5);
      end
    end
    if (rst_n && command.rsp_valid) begin
      command_response_cycle = cycle;
    end
  end

  // ==========================================================================
  // Channel window stub
  // ==========================================================================

  // Words of channel s at [64 s + w]. A write to an active channel is
  // refused and changes nothing.
  logic [31:0] window_memory        [CHANNELS_MAX * 64];
  bit          channel_active       [     CHANNELS_MAX];
  bit          window_hold;
  bit          window_at_once;
  int          window_ready_percent;
  bit          window_pending;
  bit          window_answer_now;
  int          window_countdown;
  bit          window_write_q;
  int          window_key_q;
  logic [31:0] window_wdata_q;
  int          window_requests;

  function automatic logic [31:0] window_initial(input int key);
    return 32'h5A00_0000 ^ (key * 32'h0001_0DCB);
  endfunction

  function automatic void window_serve(input bit write, input int key, input logic [31:0] wdata);
    channel_window.rsp_valid = 1'b1;
    channel_window.rsp_error = write && channel_active[key/64];
    channel_window.rsp_rdata = write ? 32'h0 : window_memory[key];
    if (write && !channel_active[key/64]) begin
      window_memory[key] = wdata;
    end
  endfunction

  always @(negedge clk) begin
    channel_window.rsp_valid = 1'b0;
    channel_window.rsp_error = 1'b0;
    channel_window.rsp_rdata = $urandom;
    channel_window.req_ready = 1'b0;
    window_answer_now        = 1'b0;
    if (!rst_n) begin
      window_pending = 1'b0;
    end else if (window_pending) begin
      if (window_countdown > 0) begin
        window_countdown--;
      end else if (!window_hold) begin
        window_serve(window_write_q, window_key_q, window_wdata_q);
        window_pending = 1'b0;
      end
    end else begin
      channel_window.req_ready = ($urandom_range(99) < window_ready_percent);
      if (channel_window.req_ready && channel_window.req_valid && window_at_once &&
          !window_hold) begin
        window_serve(channel_window.req_write,
                     64 * int'(channel_window.req_select) + int'(channel_window.req_word),
                     channel_window.req_wdata);
        window_answer_now = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && channel_window.req_valid && channel_window.req_ready) begin
      window_requests++;
      if (!window_answer_now) begin
        window_pending   = 1'b1;
        window_countdown = $urandom_range(0, 5);
        window_write_q   = channel_window.req_write;
        window_key_q     = 64 * int'(channel_window.req_select) + int'(channel_window.req_word);
        window_wdata_q   = channel_window.req_wdata;
      end
    end
  end

  // ==========================================================================
  // Pulse monitors
  // ==========================================================================

  int          seen_engine_clear;
  int          seen_load_start;
  int          seen_acq_start;
  int          seen_acq_abort;
  int          seen_tic_arm;
  int          seen_tic_now;
  int          seen_pps_arm;
  int          seen_pps_step;
  int          seen_ring_irq_clear [RINGS];
  logic        seen_load_target;
  logic [31:0] seen_pps_step_value;

  always @(posedge clk) begin
    if (rst_n) begin
      if (engine_clear) seen_engine_clear++;
      if (load_start) begin
        seen_load_start++;
        seen_load_target = load_cfg.to_snapshot;
      end
      if (acq_start) seen_acq_start++;
      if (acq_abort) seen_acq_abort++;
      if (time_command.tic_arm) seen_tic_arm++;
      if (time_command.tic_now) seen_tic_now++;
      if (time_command.pps_arm) seen_pps_arm++;
      if (time_command.pps_step) begin
        seen_pps_step++;
        seen_pps_step_value = time_command.pps_step_value;
      end
      for (int r = 0; r < RINGS; r++) begin
        if (ring_irq_clear[r]) seen_ring_irq_clear[r]++;
      end
    end
  end

  // ==========================================================================
  // Register map
  // ==========================================================================

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_WO,
    ACCESS_W1S,
    ACCESS_W1C,
    ACCESS_WINDOW
  } access_e;

  typedef struct {
    string           name;
    logic [15:0]     address;
    access_e access;
    logic [31:0]     reset_value;
    logic [31:0]     writable;
  } register_t;

  register_t registers[$];
  int        index_of [logic [15:0]];

  function automatic void add(input string name, input int address, input access_e access,
                              input logic [31:0] reset_value, input logic [31:0] writable);
    register_t entry;
    entry.name              = name;
    entry.address           = 16'(address);
    entry.access            = access;
    entry.reset_value       = reset_value;
    entry.writable          = writable;
    index_of[entry.address] = registers.size();
    registers.push_back(entry);
  endfunction

  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_SCRATCH = 16'h0008;
  localparam logic [15:0] A_LATEST_LO = 16'h0114;
  localparam logic [15:0] A_LATEST_HI = 16'h0118;
  localparam logic [15:0] A_ENG_CLEAR = 16'h0360;
  localparam logic [15:0] A_CMD_WORD0 = 16'h0400;
  localparam logic [15:0] A_CMD_WORD3 = 16'h040C;
  localparam logic [15:0] A_CH_SELECT = 16'h0500;
  localparam logic [15:0] A_CH_WORD = 16'h0504;
  localparam logic [15:0] A_CH_DATA = 16'h0508;
  localparam logic [15:0] A_BW_SELECT = 16'h0600;
  localparam logic [15:0] A_BW_DATA = 16'h0604;
  localparam logic [15:0] A_ACQ_CTRL = 16'h0700;
  localparam logic [15:0] A_ACQ_SIZE = 16'h0708;
  localparam logic [15:0] A_DOPPLER_INDEX = 16'h0740;
  localparam logic [15:0] A_DOPPLER_DATA = 16'h0744;
  localparam logic [15:0] A_TIC_CTRL = 16'h0800;
  localparam logic [15:0] A_TIC_NEXT_HI = 16'h080C;
  localparam logic [15:0] A_PPS_STEP = 16'h083C;
  localparam logic [15:0] A_PPS_START_HI = 16'h0848;
  localparam logic [15:0] A_LOAD_CTRL = 16'h0A10;
  localparam logic [15:0] A_LOAD_STATUS = 16'h0A14;
  localparam logic [15:0] A_INT_STATUS = 16'h0B00;
  localparam logic [15:0] A_INT_MASK = 16'h0B04;

  function automatic logic [15:0] ring_address(input int r, input int offset);
    return 16'(16'h0900 + 16'h40 * r + offset);
  endfunction

  function automatic logic [15:0] engine_address(input int e, input int offset);
    return 16'(16'h0320 + 16'h10 * e + offset);
  endfunction

  // A reset value that the map leaves open is taken as 0
  function automatic void build_map();
    add("ID", 'h0000, ACCESS_RO, 32'h4B47_0100, 0);
    add("BUILD", 'h0004, ACCESS_RO, 0, 0);
    add("SCRATCH", 'h0008, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("SAMPLE_CTRL", 'h0100, ACCESS_RW, 0, 32'h1);
    add("SAMPLE_TIMEOUT", 'h0104, ACCESS_RW, 1000, 32'h00FF_FFFF);
    add("SAMPLE_STATUS", 'h0108, ACCESS_RO, 0, 0);
    add("RESTART_COUNT_LO", 'h010C, ACCESS_RO, 0, 0);
    add("RESTART_COUNT_HI", 'h0110, ACCESS_RO, 0, 0);
    add("LATEST_COUNT_LO", 'h0114, ACCESS_RO, 0, 0);
    add("LATEST_COUNT_HI", 'h0118, ACCESS_RO, 0, 0);
    add("HIST_CTRL", 'h0120, ACCESS_RW, 16, 32'h1F);
    add("HIST_SEQUENCE", 'h0124, ACCESS_RO, 0, 0);
    add("AGC_CTRL", 'h0128, ACCESS_RW, 32'h8080_0100, 32'hFFFF_0F03);
    add("AGC_THRESHOLD", 'h012C, ACCESS_RW, 32'h4000_2000, 32'hFFFF_FFFF);
    add("AGC_GAIN", 'h0130, ACCESS_RO, 32'h8080, 0);
    for (int c = 0; c < 16; c++) begin
      add($sformatf("HIST_L1_I[%0d]", c), 'h0140 + 4 * c, ACCESS_RO, 0, 0);
      add($sformatf("HIST_L1_Q[%0d]", c), 'h0180 + 4 * c, ACCESS_RO, 0, 0);
      add($sformatf("HIST_L5[%0d]", c), 'h01C0 + 4 * c, ACCESS_RO, 0, 0);
    end
    add("FE_NCO_L1", 'h0200, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("FE_NCO_G1", 'h0204, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("FE_NCO_L5", 'h0208, ACCESS_RW, 0, 32'hFFFF_FFFF);
    for (int b = 0; b < 3; b++) begin
      int base = 'h0240 + 'h40 * b;
      add($sformatf("MIT_BLANK[%0d]", b), base + 'h00, ACCESS_RW, 32'h0010_7FFF, 32'h03FF_FFFF);
      add($sformatf("MIT_NOTCH[%0d]", b), base + 'h04, ACCESS_RW, 32'h40, 32'hF3);
      add($sformatf("MIT_SCALE[%0d]", b), base + 'h08, ACCESS_RW, 32'h200, 32'h1FFF);
      add($sformatf("MIT_SCALE_LIMITS[%0d]", b), base + 'h0C, ACCESS_RW, 32'h0100_0040,
          32'h07FF_07FF);
      add($sformatf("MIT_POWER_IN[%0d]", b), base + 'h10, ACCESS_RO, 0, 0);
      add($sformatf("MIT_POWER_OUT[%0d]", b), base + 'h14, ACCESS_RO, 0, 0);
      add($sformatf("MIT_WINDOW[%0d]", b), base + 'h18, ACCESS_RO, 0, 0);
      add($sformatf("MIT_SEQUENCE[%0d]", b), base + 'h1C, ACCESS_RO, 0, 0);
      add($sformatf("MIT_NOTCH_FREQ[%0d]", b), base + 'h20, ACCESS_RO, 0, 0);
    end
    for (int b = 0; b < 3; b++) begin
      add($sformatf("RING_NEWEST[%0d]", b), 'h0300 + 4 * b, ACCESS_RO, 0, 0);
    end
    add("OVERRUN_COUNT", 'h0310, ACCESS_RO, 0, 0);
    add("ACTIVE_CHANNELS", 'h0314, ACCESS_RO, 0, 0);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      add($sformatf("ENG_BUSY_LO[%0d]", e), engine_address(e, 'h0), ACCESS_RO, 0, 0);
      add($sformatf("ENG_BUSY_HI[%0d]", e), engine_address(e, 'h4), ACCESS_RO, 0, 0);
      add($sformatf("ENG_TOTAL_LO[%0d]", e), engine_address(e, 'h8), ACCESS_RO, 0, 0);
      add($sformatf("ENG_TOTAL_HI[%0d]", e), engine_address(e, 'hC), ACCESS_RO, 0, 0);
    end
    add("ENG_CLEAR", 'h0360, ACCESS_W1S, 0, 0);
    for (int w = 0; w < 4; w++) begin
      add($sformatf("CMD_WORD%0d", w), 'h0400 + 4 * w, ACCESS_WO, 0, 0);
    end
    add("CMD_LEVEL", 'h0410, ACCESS_RO, 0, 0);
    add("CMD_REFUSED", 'h0414, ACCESS_RO, 0, 0);
    add("CH_SELECT", 'h0500, ACCESS_RW, 0, 32'h7F);
    add("CH_WORD", 'h0504, ACCESS_RW, 0, 32'h3F);
    add("CH_DATA", 'h0508, ACCESS_WINDOW, 0, 0);
    add("BW_SELECT", 'h0600, ACCESS_RW, 0, 32'h7F);
    add("BW_DATA", 'h0604, ACCESS_WINDOW, 0, 0);
    add("ACQ_CTRL", 'h0700, ACCESS_RW, 0, 32'h774);
    add("ACQ_STATUS", 'h0704, ACCESS_RO, 0, 0);
    add("ACQ_SIZE", 'h0708, ACCESS_RW, 0, 32'h003F_0F0F);
    add("ACQ_MIXER", 'h070C, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("ACQ_DECIM", 'h0710, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("ACQ_LENGTH", 'h0714, ACCESS_RW, 0, 32'h0001_FFFF);
    add("ACQ_CACHE", 'h0718, ACCESS_RW, 0, 32'hF);
    add("ACQ_WINDOW", 'h071C, ACCESS_RW, 0, 32'h3FFF);
    add("ACQ_ADDR_LO", 'h0720, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("ACQ_ADDR_HI", 'h0724, ACCESS_RW, 0, 32'hFF);
    add("ACQ_CYCLES", 'h072C, ACCESS_RO, 0, 0);
    add("ACQ_FIRST_LO", 'h0730, ACCESS_RO, 0, 0);
    add("ACQ_FIRST_HI", 'h0734, ACCESS_RO, 0, 0);
    add("DOPPLER_INDEX", 'h0740, ACCESS_RW, 0, 32'h3F);
    add("DOPPLER_DATA", 'h0744, ACCESS_WINDOW, 0, 0);
    for (int w = 0; w < 8; w++) begin
      add($sformatf("ACQ_CODE[%0d]", w), 'h0760 + 4 * w, ACCESS_RW, 0, 32'hFFFF_FFFF);
    end
    add("TIC_CTRL", 'h0800, ACCESS_RW, 0, 32'h1);
    add("TIC_PERIOD", 'h0804, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TIC_NEXT_LO", 'h0808, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TIC_NEXT_HI", 'h080C, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("TIC_STATUS", 'h0810, ACCESS_RO, 0, 0);
    add("EVENT_CTRL", 'h0820, ACCESS_RW, 0, 32'h1);
    add("EVENT_STATUS", 'h0828, ACCESS_RO, 0, 0);
    add("PPS_CTRL", 'h0830, ACCESS_RW, 0, 32'h1);
    add("PPS_PERIOD", 'h0834, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("PPS_FRACTION", 'h0838, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("PPS_STEP", 'h083C, ACCESS_WO, 0, 0);
    add("PPS_WIDTH", 'h0840, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("PPS_START_LO", 'h0844, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("PPS_START_HI", 'h0848, ACCESS_RW, 0, 32'hFFFF_FFFF);
    for (int r = 0; r < RINGS; r++) begin
      add($sformatf("RING_BASE_LO[%0d]", r), ring_address(r, 'h00), ACCESS_RW, 0, 32'hFFFF_FFFF);
      add($sformatf("RING_BASE_HI[%0d]", r), ring_address(r, 'h04), ACCESS_RW, 0, 32'hFF);
      add($sformatf("RING_SIZE[%0d]", r), ring_address(r, 'h08), ACCESS_RW, 12, 32'h1F);
      add($sformatf("RING_CTRL[%0d]", r), ring_address(r, 'h0C), ACCESS_RW, 0, 32'h1);
      add($sformatf("RING_WRITE[%0d]", r), ring_address(r, 'h10), ACCESS_RO, 0, 0);
      add($sformatf("RING_READ[%0d]", r), ring_address(r, 'h14), ACCESS_RW, 0, 32'h00FF_FFFF);
      add($sformatf("RING_STATUS[%0d]", r), ring_address(r, 'h18), ACCESS_W1C, 0, 0);
      add($sformatf("RING_DISCARDED[%0d]", r), ring_address(r, 'h1C), ACCESS_RO, 0, 0);
      add($sformatf("RING_IRQ_COUNT[%0d]", r), ring_address(r, 'h20), ACCESS_RW, 1, 32'hFFFF);
      add($sformatf("RING_IRQ_TIMEOUT[%0d]", r), ring_address(r, 'h24), ACCESS_RW, 0,
          32'h00FF_FFFF);
    end
    add("LOAD_ADDR_LO", 'h0A00, ACCESS_RW, 0, 32'hFFFF_FFFF);
    add("LOAD_ADDR_HI", 'h0A04, ACCESS_RW, 0, 32'hFF);
    add("LOAD_WORDS", 'h0A08, ACCESS_RW, 0, 32'h3FFF);
    add("LOAD_TARGET", 'h0A0C, ACCESS_RW, 0, 32'h1FFF);
    add("LOAD_CTRL", 'h0A10, ACCESS_W1S, 0, 0);
    add("LOAD_STATUS", 'h0A14, ACCESS_W1C, 0, 0);
    add("INT_STATUS", 'h0B00, ACCESS_W1C, 0, 0);
    add("INT_MASK", 'h0B04, ACCESS_RW, 0, 32'h7FFF);
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  logic     [31:0] shadow                [logic               [15:0]];
  logic     [31:0] command_words         [                3];
  logic     [31:0] latest_high;
  logic     [31:0] busy_high             [      ENGINES_MAX];
  logic     [31:0] total_low             [      ENGINES_MAX];
  logic     [31:0] total_high            [      ENGINES_MAX];
  logic     [31:0] window_model          [CHANNELS_MAX * 64];
  logic     [31:0] bandwidth_model       [BANDWIDTH_ENTRIES]          [BANDWIDTH_WORDS];
  logic     [31:0] doppler_model         [ DOPPLER_BINS_MAX];
  logic     [14:0] int_status_model;
  logic     [ 3:0] ring_error_model;
  bit              load_error_model;
  bit              load_target_model;
  command_t        expected_pushes       [                $];

  int              expect_engine_clear;
  int              expect_load_start;
  int              expect_acq_start;
  int              expect_acq_abort;
  int              expect_tic_arm;
  int              expect_tic_now;
  int              expect_pps_arm;
  int              expect_pps_step;
  int              expect_ring_irq_clear [            RINGS];
  logic     [31:0] expect_pps_step_value;
  logic            expect_load_target;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] data,
                                        input logic [3:0] strobe);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  function automatic void model_reset();
    foreach (registers[i]) begin
      if (registers[i].access == ACCESS_RW) begin
        shadow[registers[i].address] = registers[i].reset_value;
      end
    end
    command_words     = '{default: '0};
    latest_high       = '0;
    busy_high         = '{default: '0};
    total_low         = '{default: '0};
    total_high        = '{default: '0};
    bandwidth_model   = '{default: '{default: '0}};
    doppler_model     = '{default: '0};
    int_status_model  = '0;
    ring_error_model  = '0;
    load_error_model  = 1'b0;
    load_target_model = 1'b0;
  endfunction

  function automatic bit acq_locked(input logic [15:0] address);
    return address > A_ACQ_CTRL && address < A_TIC_CTRL && address != 16'h0704;
  endfunction

  function automatic logic [31:0] build_value();
    return 32'(NUM_CHANNELS % 256) | (32'(NUM_ENGINES) << 8) | (32'(NUM_LANES) << 12) |
        (32'($clog2(FFT_MAX_POINTS)) << 16);
  endfunction

  // Read-only values from the status inputs, field by field
  function automatic logic [31:0] status_value(input logic [15:0] address);
    logic [31:0] value = '0;
    if (address == 16'h0000) value = 32'h4B47_0100;
    if (address == 16'h0004) value = build_value();
    if (address == 16'h0108) begin
      value = {ingest_status.restarts, 14'd0, ingest_status.clock_lost, ingest_status.open};
    end
    if (address == 16'h010C) value = ingest_status.first_count[31:0];
    if (address == 16'h0110) value = ingest_status.first_count[63:32];
    if (address == 16'h0114) value = ingest_status.latest_count[31:0];
    if (address == 16'h0118) value = latest_high;
    if (address == 16'h0124) value = {16'd0, ingest_status.histogram_sequence};
    if (address == 16'h0130) value = {16'd0, ingest_status.agc_gain[1], ingest_status.agc_gain[0]};
    if (address >= 16'h0140 && address < 16'h0200) begin
      value = 32'(ingest_status.histogram[(address-16'h0140)/64][(address%64)/4]);
    end
    for (int b = 0; b < 3; b++) begin
      logic [15:0] base = 16'(16'h0240 + 16'h40 * b);
      if (address == base + 16'h10) value = mitig_status[b].power_in;
      if (address == base + 16'h14) value = mitig_status[b].power_out;
      if (address == base + 16'h18) begin
        value = {4'd0, mitig_status[b].scale, 5'd0, mitig_status[b].blank_count};
      end
      if (address == base + 16'h1C) value = {16'd0, mitig_status[b].window_sequence};
      if (address == base + 16'h20) begin
        value = {mitig_status[b].notch_frequency[1], mitig_status[b].notch_frequency[0]};
      end
      if (address == 16'(16'h0300 + 4 * b)) value = ring_status.newest[b][31:0];
    end
    if (address == 16'h0310) value = sched_status.overrun_count;
    if (address == 16'h0314) value = {24'd0, sched_status.active_channels};
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (address == engine_address(e, 0)) value = sched_status.busy[e][31:0];
      if (address == engine_address(e, 4)) value = busy_high[e];
      if (address == engine_address(e, 8)) value = total_low[e];
      if (address == engine_address(e, 12)) value = total_high[e];
    end
    if (address == 16'h0410) value = {23'd0, sched_status.command_level};
    if (address == 16'h0414) value = sched_status.command_refused;
    if (address == 16'h0704) value = {8'd0, acq_result, acq_job, 7'd0, acq_busy};
    if (address == 16'h072C) value = acq_cycles;
    if (address == 16'h0730) value = acq_first[31:0];
    if (address == 16'h0734) value = acq_first[63:32];
    if (address == 16'h0810) begin
      value = {
        15'd0,
        time_status.tic_refused,
        time_status.tic_number,
        5'd0,
        time_status.tic_armed,
        time_status.tic_pending
      };
    end
    if (address == 16'h0828) value = {time_status.pps_dropped, time_status.events_dropped};
    for (int r = 0; r < RINGS; r++) begin
      if (address == ring_address(r, 'h10)) value = 32'(ring_status_in[r].write_pointer);
      if (address == ring_address(r, 'h18)) begin
        value = {
          28'd0, ring_status_in[r].error_response, ring_status_in[r].full, ring_error_model[r]
        };
      end
      if (address == ring_address(r, 'h1C)) value = ring_status_in[r].discarded;
    end
    if (address == A_LOAD_STATUS) value = {30'd0, load_error_model, load_busy};
    if (address == A_INT_STATUS) value = {17'd0, int_status_model};
    return value;
  endfunction

  function automatic void model_read(input logic [15:0] address_in, output logic [31:0] data,
                                     output logic [1:0] response);
    logic [15:0] address = address_in & 16'hFFFC;
    data     = '0;
    response = RESP_OKAY;
    if (!index_of.exists(address)) begin
      response = RESP_SLVERR;
      return;
    end
    unique case (registers[index_of[address]].access)
      ACCESS_RW:             data = shadow[address];
      ACCESS_RO, ACCESS_W1C: data = status_value(address);
      ACCESS_WO, ACCESS_W1S: data = '0;
      ACCESS_WINDOW: begin
        if (address == A_CH_DATA) begin
          data = window_model[64*shadow[A_CH_SELECT]+shadow[A_CH_WORD]];
          shadow[A_CH_WORD] = (shadow[A_CH_WORD] + 1) % 64;
        end else if (address == A_BW_DATA) begin
          data = bandwidth_model[shadow[A_BW_SELECT][3:0]][shadow[A_BW_SELECT][6:4]];
          shadow[A_BW_SELECT][6:4] = shadow[A_BW_SELECT][6:4] + 1;
        end else begin
          data = doppler_model[shadow[A_DOPPLER_INDEX]];
          shadow[A_DOPPLER_INDEX] = (shadow[A_DOPPLER_INDEX] + 1) % 64;
        end
      end
    endcase

    // Latches behind the low words
    if (address == A_LATEST_LO) latest_high = ingest_status.latest_count[63:32];
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (address == engine_address(e, 0)) begin
        busy_high[e]  = 32'(sched_status.busy[e][47:32]);
        total_low[e]  = sched_status.total[e][31:0];
        total_high[e] = 32'(sched_status.total[e][47:32]);
      end
    end
  endfunction

  function automatic void model_write(input logic [15:0] address_in, input logic [31:0] data,
                                      input logic [3:0] strobe, output logic [1:0] response);
    logic      [15:0] address = address_in & 16'hFFFC;
    bit               full = (strobe == 4'hF);
    register_t        entry;
    response = RESP_OKAY;
    if (!index_of.exists(address)) begin
      response = RESP_SLVERR;
      return;
    end
    entry = registers[index_of[address]];

    unique case (entry.access)
      ACCESS_RW: begin
        if (!(acq_busy && (acq_locked(address) || address == A_DOPPLER_INDEX))) begin
          shadow[address] = merge(shadow[address], data, strobe) & entry.writable;
        end
        if (address == A_ACQ_CTRL && full) begin
          expect_acq_start += int'(data[0]);
          expect_acq_abort += int'(data[1]);
        end
        if (address == A_TIC_CTRL && full) expect_tic_now += int'(data[1]);
        if (address == A_TIC_NEXT_HI) expect_tic_arm++;
        if (address == A_PPS_START_HI) expect_pps_arm++;
      end

      ACCESS_RO: ;

      ACCESS_WO: begin
        if (address == A_PPS_STEP) begin
          if (full) begin
            expect_pps_step++;
            expect_pps_step_value = data;
          end
        end else if (address == A_CMD_WORD3) begin
          if (!full) begin
            response = RESP_SLVERR;
          end else begin
            expected_pushes.push_back({data, command_words[2], command_words[1], command_words[0]});
            if (queue_full) begin
              response = RESP_SLVERR;
              int_status_model[13] = 1'b1;
            end
          end
        end else if (full) begin
          command_words[(address-A_CMD_WORD0)/4] = data;
        end
      end

      ACCESS_W1S: begin
        if (full && address == A_ENG_CLEAR) expect_engine_clear += int'(data[0]);
        if (full && address == A_LOAD_CTRL && !load_busy) begin
          load_target_model = data[1];
          if (data[0]) begin
            expect_load_start++;
            expect_load_target = data[1];
          end
        end
      end

      ACCESS_W1C: begin
        if (full && address == A_INT_STATUS) begin
          int_status_model &= ~data[14:0];
          for (int r = 0; r < RINGS; r++) expect_ring_irq_clear[r] += int'(data[r]);
        end
        if (full && address == A_LOAD_STATUS && data[1]) load_error_model = 1'b0;
        for (int r = 0; r < RINGS; r++) begin
          if (full && address == ring_address(r, 'h18) && data[0]) ring_error_model[r] = 1'b0;
        end
      end

      ACCESS_WINDOW: begin
        if (address == A_CH_DATA) begin
          int key = 64 * shadow[A_CH_SELECT] + shadow[A_CH_WORD];
          if (channel_active[shadow[A_CH_SELECT]]) begin
            response = RESP_SLVERR;
          end else begin
            window_model[key] = merge(window_model[key], data, strobe);
          end
          shadow[A_CH_WORD] = (shadow[A_CH_WORD] + 1) % 64;
        end else if (address == A_BW_DATA) begin
          logic [3:0] entry_index = shadow[A_BW_SELECT][3:0];
          logic [2:0] word_index = shadow[A_BW_SELECT][6:4];
          bandwidth_model[entry_index][word_index] =
              merge(bandwidth_model[entry_index][word_index], data, strobe);
          shadow[A_BW_SELECT][6:4] = word_index + 1;
        end else if (!acq_busy) begin
          doppler_model[shadow[A_DOPPLER_INDEX]] =
              merge(doppler_model[shadow[A_DOPPLER_INDEX]], data, strobe);
          shadow[A_DOPPLER_INDEX] = (shadow[A_DOPPLER_INDEX] + 1) % 64;
        end
      end
    endcase
  endfunction

  // Interrupt sources raised by the testbench, as the model sees them
  function automatic void model_sources(input logic [14:0] sources, input logic [3:0] ring_errors);
    int_status_model |= sources;
    if (ring_errors != 0) int_status_model[9] = 1'b1;
    if (sources[14]) load_error_model = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      if (ring_errors[r]) begin
        ring_error_model[r] = 1'b1;
        shadow[ring_address(r, 'h0C)] = '0;
      end
    end
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic void check_value(input string what, input logic [63:0] actual,
                                      input logic [63:0] expected);
    if (actual !== expected) begin
      fail($sformatf("%s is %h, expected %h", what, actual, expected));
    end
  endfunction

  function automatic void check_outputs();
    check_value("sample_enable", ingest_cfg.sample_enable, shadow[16'h0100][0]);
    check_value("stop_timeout", ingest_cfg.stop_timeout, shadow[16'h0104][23:0]);
    check_value("histogram_log2", ingest_cfg.histogram_log2, shadow[16'h0120][4:0]);
    check_value("agc_loop L1", ingest_cfg.agc_loop[0], shadow[16'h0128][0]);
    check_value("agc_loop L5", ingest_cfg.agc_loop[1], shadow[16'h0128][1]);
    check_value("agc_step", ingest_cfg.agc_step, shadow[16'h0128][11:8]);
    check_value("agc_manual L1", ingest_cfg.agc_manual[0], shadow[16'h0128][23:16]);
    check_value("agc_manual L5", ingest_cfg.agc_manual[1], shadow[16'h0128][31:24]);
    check_value("agc_low", ingest_cfg.agc_low, shadow[16'h012C][15:0]);
    check_value("agc_high", ingest_cfg.agc_high, shadow[16'h012C][31:16]);

    for (int b = 0; b < 3; b++) begin
      logic [15:0] base = 16'(16'h0240 + 16'h40 * b);
      check_value($sformatf("nco_frequency[%0d]", b), dfe_cfg.nco_frequency[b],
                  shadow[16'(16'h0200+4*b)]);
      check_value("blank_threshold", mitig_cfg[b].blank_threshold, shadow[base][14:0]);
      check_value("blank_enable", mitig_cfg[b].blank_enable, shadow[base][15]);
      check_value("blank_hold", mitig_cfg[b].blank_hold, shadow[base][25:16]);
      check_value("notch_enable", mitig_cfg[b].notch_enable, shadow[base+4][1:0]);
      check_value("notch_mu_shift", mitig_cfg[b].notch_mu_shift, shadow[base+4][7:4]);
      check_value("scale", mitig_cfg[b].scale, shadow[base+8][11:0]);
      check_value("scale_adaptive", mitig_cfg[b].scale_adaptive, shadow[base+8][12]);
      check_value("scale_low", mitig_cfg[b].scale_low, shadow[base+12][10:0]);
      check_value("scale_high", mitig_cfg[b].scale_high, shadow[base+12][26:16]);
    end

    for (int r = 0; r < RINGS; r++) begin
      check_value($sformatf("ring %0d base", r), ring_cfg[r].base, {
                  shadow[ring_address(r, 4)][7:0], shadow[ring_address(r, 0)]});
      check_value("ring size_log2", ring_cfg[r].size_log2, shadow[ring_address(r, 8)][4:0]);
      check_value("ring enable", ring_cfg[r].enable, shadow[ring_address(r, 'h0C)][0]);
      check_value("ring read_pointer", ring_cfg[r].read_pointer, shadow[ring_address(r, 'h14
                  )][23:0]);
      check_value("ring irq_count", ring_cfg[r].irq_count, shadow[ring_address(r, 'h20)][15:0]);
      check_value("ring irq_timeout", ring_cfg[r].irq_timeout, shadow[ring_address(r, 'h24)][23:0]);
    end

    check_value("load address", load_cfg.address, {shadow[16'h0A04][7:0], shadow[16'h0A00]});
    check_value("load words", load_cfg.words, shadow[16'h0A08][13:0]);
    check_value("load target_word", load_cfg.target_word, shadow[16'h0A0C][12:0]);
    check_value("load to_snapshot", load_cfg.to_snapshot, load_target_model);

    check_value("acq bin_records", acq_cfg.bin_records, shadow[A_ACQ_CTRL][2]);
    check_value("acq job", acq_cfg.job, shadow[A_ACQ_CTRL][6:4]);
    check_value("acq source", acq_cfg.source, shadow[A_ACQ_CTRL][9:8]);
    check_value("acq raw_l5", acq_cfg.raw_l5, shadow[A_ACQ_CTRL][10]);
    check_value("acq size_log2", acq_cfg.size_log2, shadow[A_ACQ_SIZE][3:0]);
    check_value("acq blocks", acq_cfg.blocks, shadow[A_ACQ_SIZE][11:8]);
    check_value("acq doppler_bins", acq_cfg.doppler_bins, shadow[A_ACQ_SIZE][21:16]);
    check_value("acq mixer", acq_cfg.mixer, shadow[16'h070C]);
    check_value("acq decimation", acq_cfg.decimation, shadow[16'h0710]);
    check_value("acq length", acq_cfg.length, shadow[16'h0714][16:0]);
    check_value("acq cache_slot", acq_cfg.cache_slot, shadow[16'h0718][3:0]);
    check_value("acq window", acq_cfg.window, shadow[16'h071C][13:0]);
    check_value("acq address", acq_cfg.address, {shadow[16'h0724][7:0], shadow[16'h0720]});
    for (int w = 0; w < 8; w++) begin
      check_value($sformatf("acq code[%0d]", w), acq_cfg.code[w], shadow[16'(16'h0760+4*w)]);
    end

    check_value("tic_periodic", time_cfg.tic_periodic, shadow[A_TIC_CTRL][0]);
    check_value("tic_period", time_cfg.tic_period, shadow[16'h0804]);
    check_value("tic_next", time_cfg.tic_next, {shadow[16'h080C], shadow[16'h0808]});
    check_value("event_enable", time_cfg.event_enable, shadow[16'h0820][0]);
    check_value("pps_enable", time_cfg.pps_enable, shadow[16'h0830][0]);
    check_value("pps_period", time_cfg.pps_period, shadow[16'h0834]);
    check_value("pps_fraction", time_cfg.pps_fraction, shadow[16'h0838]);
    check_value("pps_width", time_cfg.pps_width, shadow[16'h0840]);
    check_value("pps_start", time_cfg.pps_start, {shadow[16'h0848], shadow[16'h0844]});

    for (int e = 0; e < BANDWIDTH_ENTRIES; e++) begin
      for (int w = 0; w < BANDWIDTH_WORDS; w++) begin
        if (bandwidth_table[e][w] !== bandwidth_model[e][w]) begin
          fail($sformatf(
               "bandwidth_table[%0d][%0d] is %h, expected %h",
               e,
               w,
               bandwidth_table[e][w],
               bandwidth_model[e][w]
               ));
        end
      end
    end
    for (int d = 0; d < DOPPLER_BINS_MAX; d++) begin
      if (doppler_list[d] !== doppler_model[d]) begin
        fail($sformatf("doppler_list[%0d] is %h, expected %h", d, doppler_list[d], doppler_model[d]
             ));
      end
    end
  endfunction

  function automatic void check_pulses();
    check_value("engine_clear pulses", seen_engine_clear, expect_engine_clear);
    check_value("load_start pulses", seen_load_start, expect_load_start);
    check_value("acq_start pulses", seen_acq_start, expect_acq_start);
    check_value("acq_abort pulses", seen_acq_abort, expect_acq_abort);
    check_value("tic_arm pulses", seen_tic_arm, expect_tic_arm);
    check_value("tic_now pulses", seen_tic_now, expect_tic_now);
    check_value("pps_arm pulses", seen_pps_arm, expect_pps_arm);
    check_value("pps_step pulses", seen_pps_step, expect_pps_step);
    if (expect_pps_step > 0)
      check_value("pps_step_value", seen_pps_step_value, expect_pps_step_value);
    if (expect_load_start > 0) check_value("load target", seen_load_target, expect_load_target);
    for (int r = 0; r < RINGS; r++) begin
      check_value($sformatf("ring_irq_clear[%0d] pulses", r), seen_ring_irq_clear[r],
                  expect_ring_irq_clear[r]);
    end
    while (pushed.size() > 0 && expected_pushes.size() > 0) begin
      command_t actual = pushed.pop_front();
      command_t expected = expected_pushes.pop_front();
      check_value("pushed command low", actual[63:0], expected[63:0]);
      check_value("pushed command high", actual[127:64], expected[127:64]);
    end
    check_value("unmatched pushes", 64'(pushed.size()), 64'(expected_pushes.size()));
  endfunction

  function automatic void check_irq();
    logic [14:0] enabled = int_status_model & shadow[A_INT_MASK][14:0];
    check_value("irq_ring", irq_ring, |enabled[3:0]);
    check_value("irq_acq", irq_acq, enabled[4]);
    check_value("irq_time", irq_time, |enabled[8:5]);
    check_value("irq_error", irq_error, |enabled[14:9]);
  endfunction

  // ==========================================================================
  // AXI4-Lite manager
  // ==========================================================================

  // One process drives the port and checks every result against the model,
  // and tests queue requests to it. Ready and valid are sampled on the
  // rising edge before the design updates, and everything else changes on
  // the falling edge. A request without a check leaves the model alone.
  typedef enum int {
    REQUEST_WRITE,
    REQUEST_READ,
    REQUEST_BOTH
  } request_kind_e;

  typedef struct {
    request_kind_e kind;
    logic [15:0]   address;
    logic [31:0]   data;
    logic [3:0]    strobe;
    int            address_delay;
    int            data_delay;     // below 0 the write data is never offered
    int            read_delay;
    bit            hold_response;  // bready and rready stay low
    bit            check;
  } request_t;

  typedef struct {
    bit          aborted;
    logic [1:0]  write_response;
    logic [1:0]  read_response;
    logic [31:0] read_data;
  } result_t;

  // The counts wake the waiting processes
  request_t    requests             [$];
  result_t     results              [$];
  int          requests_posted;
  int          requests_taken;
  int          results_posted;
  int          results_taken;
  int          backpressure_percent;
  int          max_delay;
  int unsigned write_response_cycle;

  function automatic bit ready_now(input bit hold);
    return !hold && ($urandom_range(99) >= backpressure_percent);
  endfunction

  initial begin : manager
    forever begin
      request_t request;
      result_t  result;
      wait (requests_posted != requests_taken);
      requests_taken++;
      request = requests.pop_front();
      result  = '{default: '0};

      fork
        if (request.kind != REQUEST_READ) begin
          fork
            begin
              repeat (request.address_delay) @(negedge clk);
              axil.awvalid = 1'b1;
              axil.awaddr  = request.address;
              axil.awprot  = 3'($urandom);
              do @(posedge clk); while (!axil.awready && rst_n);
              result.aborted |= !rst_n;
              @(negedge clk);
              axil.awvalid = 1'b0;
              axil.awaddr  = 16'($urandom);
            end
            if (request.data_delay >= 0) begin
              repeat (request.data_delay) @(negedge clk);
              axil.wvalid = 1'b1;
              axil.wdata  = request.data;
              axil.wstrb  = request.strobe;
              do @(posedge clk); while (!axil.wready && rst_n);
              result.aborted |= !rst_n;
              @(negedge clk);
              axil.wvalid = 1'b0;
              axil.wdata  = $urandom;
            end else begin
              do @(posedge clk); while (rst_n);
              result.aborted = 1'b1;
              @(negedge clk);
            end
          join

          if (!result.aborted) begin
            forever begin
              axil.bready = ready_now(request.hold_response);
              @(posedge clk);
              if (!rst_n || (axil.bvalid && axil.bready)) break;
              @(negedge clk);
            end
            result.aborted |= !rst_n;
            result.write_response = axil.bresp;
            write_response_cycle  = cycle;
            @(negedge clk);
            axil.bready = 1'b0;
          end
        end

        if (request.kind != REQUEST_WRITE) begin
          repeat (request.read_delay) @(negedge clk);
          axil.arvalid = 1'b1;
          axil.araddr  = request.address;
          axil.arprot  = 3'($urandom);
          do @(posedge clk); while (!axil.arready && rst_n);
          result.aborted |= !rst_n;
          @(negedge clk);
          axil.arvalid = 1'b0;
          axil.araddr  = 16'($urandom);

          if (!result.aborted) begin
            forever begin
              axil.rready = ready_now(request.hold_response);
              @(posedge clk);
              if (!rst_n || (axil.rvalid && axil.rready)) break;
              @(negedge clk);
            end
            result.aborted |= !rst_n;
            result.read_data     = axil.rdata;
            result.read_response = axil.rresp;
            @(negedge clk);
            axil.rready = 1'b0;
          end
        end
      join

      if (request.check) check_result(request, result);
      results.push_back(result);
      results_posted++;
    end
  end

  function automatic void check_result(input request_t request, input result_t result);
    logic [31:0] expected_data;
    logic [ 1:0] expected_response;
    if (request.kind == REQUEST_WRITE) begin
      model_write(request.address, request.data, request.strobe, expected_response);
      if (result.write_response !== expected_response) begin
        fail($sformatf(
             "write %h (strobe %b) to %h answered %0d, expected %0d",
             request.data,
             request.strobe,
             request.address,
             result.write_response,
             expected_response
             ));
      end
      check_outputs();
      check_pulses();
    end else begin
      model_read(request.address, expected_data, expected_response);
      if (result.read_response !== expected_response || result.read_data !== expected_data) begin
        fail($sformatf(
             "read %h returned %h/%0d, expected %h/%0d (%s)",
             request.address,
             result.read_data,
             result.read_response,
             expected_data,
             expected_response,
             index_of.exists(
                 request.address & 16'hFFFC
             ) ? registers[index_of[request.address&16'hFFFC]].name : "unmapped"
             ));
      end
    end
  endfunction

  task automatic issue(input request_t request, output result_t result);
    requests.push_back(request);
    requests_posted++;
    wait (results_posted != results_taken);
    results_taken++;
    result = results.pop_front();
  endtask

  // Orders are 0 (address and data together), 1 (address first) and 2 (data first)
  function automatic request_t write_request(input logic [15:0] address, input logic [31:0] data,
                                             input logic [3:0] strobe, input int order);
    request_t request;
    int       first = $urandom_range(0, max_delay);
    int       gap = 1 + $urandom_range(0, max_delay);
    request.kind          = REQUEST_WRITE;
    request.address       = address;
    request.data          = data;
    request.strobe        = strobe;
    request.address_delay = (order == 2) ? first + gap : first;
    request.data_delay    = (order == 1) ? first + gap : first;
    request.read_delay    = 0;
    request.hold_response = 1'b0;
    request.check         = 1'b1;
    return request;
  endfunction

  function automatic request_t read_request(input logic [15:0] address);
    request_t request;
    request.kind          = REQUEST_READ;
    request.address       = address;
    request.data          = '0;
    request.strobe        = '0;
    request.address_delay = 0;
    request.data_delay    = 0;
    request.read_delay    = $urandom_range(0, max_delay);
    request.hold_response = 1'b0;
    request.check         = 1'b1;
    return request;
  endfunction

  task automatic check_write(input logic [15:0] address, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF, input int order = -1);
    result_t result;
    issue(write_request(address, data, strobe, (order < 0) ? $urandom_range(0, 2) : order), result);
  endtask

  task automatic check_read(input logic [15:0] address);
    result_t result;
    issue(read_request(address), result);
  endtask

  // Access at once, without delays and without a model check
  task automatic write_now(input logic [15:0] address, input logic [31:0] data,
                           output result_t result);
    request_t request = write_request(address, data, 4'hF, 0);
    request.address_delay = 0;
    request.data_delay    = 0;
    request.check         = 1'b0;
    issue(request, result);
  endtask

  task automatic read_now(input logic [15:0] address, output result_t result);
    request_t request = read_request(address);
    request.read_delay = 0;
    request.check      = 1'b0;
    issue(request, result);
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  task automatic reset_cycles(input int cycles);
    rst_n = 1'b0;
    #1;
    check_quiet("the first reset cycle");
    repeat (cycles) begin
      @(negedge clk);
      check_quiet("reset");
    end
    rst_n = 1'b1;
    model_reset();
  endtask

  function automatic void check_quiet(input string when);
    if (axil.awready || axil.wready || axil.arready || axil.bvalid || axil.rvalid) begin
      fail($sformatf("handshake signal high in %s", when));
    end
    if (irq_ring || irq_acq || irq_time || irq_error) begin
      fail($sformatf("interrupt high in %s", when));
    end
  endfunction

  task automatic pulse_sources(input logic [14:0] sources, input logic [3:0] ring_errors);
    source_pulse     = sources;
    ring_error_pulse = ring_errors;
    @(negedge clk);
    source_pulse     = '0;
    ring_error_pulse = '0;
    model_sources(sources, ring_errors);
    repeat (3) @(negedge clk);
  endtask

  task automatic randomize_status();
    for (int c = 0; c < CONVERTERS; c++) begin
      for (int b = 0; b < HIST_BINS; b++) ingest_status.histogram[c][b] = HIST_COUNT_W'($urandom);
    end
    ingest_status.open               = 1'($urandom);
    ingest_status.clock_lost         = 1'($urandom);
    ingest_status.restarts           = 16'($urandom);
    ingest_status.first_count        = {$urandom, $urandom};
    ingest_status.latest_count       = {$urandom, $urandom};
    ingest_status.agc_gain           = 16'($urandom);
    ingest_status.histogram_sequence = 16'($urandom);
    for (int b = 0; b < BANDS; b++) begin
      mitig_status[b].power_in        = $urandom;
      mitig_status[b].power_out       = $urandom;
      mitig_status[b].blank_count     = QUANT_COUNT_W'($urandom);
      mitig_status[b].scale           = SCALE_W'($urandom);
      mitig_status[b].window_sequence = 16'($urandom);
      mitig_status[b].notch_frequency = $urandom;
      ring_status.newest[b]           = {$urandom, $urandom};
    end
    for (int e = 0; e < ENGINES_MAX; e++) begin
      sched_status.busy[e]  = {$urandom, $urandom};
      sched_status.total[e] = {$urandom, $urandom};
    end
    sched_status.overrun_count   = $urandom;
    sched_status.active_channels = 8'($urandom);
    sched_status.command_level   = 9'($urandom);
    sched_status.command_refused = $urandom;
    for (int r = 0; r < RINGS; r++) begin
      ring_status_in[r].write_pointer  = RING_PTR_W'($urandom);
      ring_status_in[r].full           = 1'($urandom);
      ring_status_in[r].error_response = 2'($urandom);
      ring_status_in[r].discarded      = $urandom;
    end
    acq_job     = 8'($urandom);
    acq_result  = 8'($urandom);
    acq_cycles  = $urandom;
    acq_first   = {$urandom, $urandom};
    time_status = $bits(time_status)'({$urandom, $urandom});
  endtask

  // Status inputs at their documented reset values
  task automatic reset_status();
    ingest_status             = '0;
    ingest_status.agc_gain    = 16'h8080;
    mitig_status              = '0;
    ring_status.valid         = '0;
    ring_status.newest        = '0;
    ring_status.writing_valid = '0;
    ring_status.writing       = '0;
    ring_status.complete      = '0;
    sched_status              = '0;
    ring_status_in            = '0;
    acq_job                   = '0;
    acq_result                = '0;
    acq_cycles                = '0;
    acq_first                 = '0;
    acq_busy                  = 1'b0;
    load_busy                 = 1'b0;
    time_status               = '0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  logic [15:0] holes[$];

  function automatic void build_holes();
    holes = '{
        16'h000C,
        16'h00FC,
        16'h011C,
        16'h0134,
        16'h013C,
        16'h020C,
        16'h023C,
        16'h0264,
        16'h02A4,
        16'h02E4,
        16'h02FC,
        16'h030C,
        16'h0318,
        16'h031C,
        16'h0364,
        16'h03FC,
        16'h0418,
        16'h04FC,
        16'h050C,
        16'h0608,
        16'h0728,
        16'h073C,
        16'h0748,
        16'h0780,
        16'h0814,
        16'h0824,
        16'h082C,
        16'h084C,
        16'h0928,
        16'h093C,
        16'h09FC,
        16'h0A18,
        16'h0B08,
        16'h0BFC,
        16'h0C00,
        16'h0F00,
        16'h1000,
        16'h1008,
        16'h4B00,
        16'h8000,
        16'hFFFC
    };
    for (int e = NUM_ENGINES; e < ENGINES_MAX; e++) begin
      for (int k = 0; k < 4; k++) holes.push_back(engine_address(e, 4 * k));
    end
  endfunction

  task automatic test_first_cycle_access(input string after, input bit write_first);
    result_t    result;
    logic [1:0] response;
    if (write_first) begin
      write_now(A_SCRATCH, 32'h1234_5678, result);
      if (result.write_response !== RESP_OKAY) begin
        fail($sformatf("first write after %s answered %0d", after, result.write_response));
      end
      model_write(A_SCRATCH, 32'h1234_5678, 4'hF, response);
      check_read(A_SCRATCH);
    end else begin
      read_now(A_ID, result);
      if (result.read_data !== 32'h4B47_0100 || result.read_response !== RESP_OKAY) begin
        fail($sformatf(
             "first read after %s returned %h/%0d", after, result.read_data, result.read_response));
      end
    end
  endtask

  task automatic test_reset_values();
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_WINDOW) begin
        result_t         result;
        request_t        request = read_request(registers[i].address);
        logic     [31:0] expected = registers[i].reset_value;
        if (registers[i].address == 16'h0004) expected = build_value();
        request.check = 1'b0;
        issue(request, result);
        if (result.read_data !== expected || result.read_response !== RESP_OKAY) begin
          fail($sformatf(
               "%s reset value %h/%0d, expected %h",
               registers[i].name,
               result.read_data,
               result.read_response,
               expected
               ));
        end
      end
    end
    check_outputs();
  endtask

  task automatic test_access_types();
    foreach (registers[i]) begin
      register_t entry = registers[i];
      logic [31:0] data = $urandom;
      if (entry.address == A_ACQ_CTRL) data[1:0] = 2'b00;
      if (entry.address == A_TIC_CTRL) data[1] = 1'b0;
      unique case (entry.access)
        ACCESS_RW, ACCESS_RO: begin
          check_write(entry.address, data);
          check_read(entry.address);
          check_write(entry.address, ~data, 4'(1 << $urandom_range(0, 3)));
          check_read(entry.address);
          check_write(entry.address, $urandom, 4'($urandom));
          check_read(entry.address);
        end
        ACCESS_WO, ACCESS_W1S: begin
          if (entry.address != A_CMD_WORD3) check_read(entry.address);
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_unmapped();
    foreach (holes[i]) begin
      check_read(holes[i]);
      check_write(holes[i], $urandom);
    end
    for (int n = 0; n < 200; n++) begin
      logic [15:0] address = 16'($urandom);
      if (!index_of.exists(address & 16'hFFFC)) begin
        check_write(address, $urandom, 4'($urandom));
        check_read(address);
      end
    end
    check_read(A_SCRATCH);
    check_write(A_SCRATCH + 16'd3, 32'hCAFE_F00D);
    check_read(A_SCRATCH + 16'd1);
  endtask

  task automatic test_same_cycle();
    for (int n = 0; n < 8; n++) begin
      logic     [31:0] value = $urandom;
      logic     [ 1:0] expected;
      result_t         result;
      request_t        request = write_request(A_SCRATCH, value, 4'hF, 0);
      request.kind          = REQUEST_BOTH;
      request.address_delay = 0;
      request.data_delay    = 0;
      request.check         = 1'b0;
      issue(request, result);
      model_write(A_SCRATCH, value, 4'hF, expected);
      if (result.read_data !== value || result.read_response !== RESP_OKAY ||
          result.write_response !== RESP_OKAY) begin
        fail($sformatf(
             "read beside a write returned %h, expected the written %h", result.read_data, value));
      end
    end
  endtask

  task automatic test_orders();
    for (int order = 0; order < 3; order++) begin
      for (int n = 0; n < 20; n++) begin
        check_write(A_SCRATCH, $urandom, 4'hF, order);
        check_read(A_SCRATCH);
        check_write(16'h0A00, $urandom, 4'($urandom), order);
        check_read(16'h0A00);
      end
    end
  endtask

  task automatic test_commands();
    check_write(A_CMD_WORD0, 32'h0102_0301);
    check_write(16'h0404, 32'h0000_0010);
    check_write(16'h0408, 32'hAAAA_5555);
    queue_full = 1'b0;
    for (int n = 0; n < 10; n++) begin
      command_at_once = (n % 3 == 0);
      check_write(A_CMD_WORD3, $urandom);
      if (int'(write_response_cycle) <= int'(command_response_cycle)) begin
        fail("push answered before the queue responded");
      end
    end

    queue_full = 1'b1;
    for (int n = 0; n < 6; n++) begin
      command_at_once = (n % 2 == 0);
      check_write(A_CMD_WORD3, $urandom);
      if (int'(write_response_cycle) <= int'(command_response_cycle)) begin
        fail("refused push answered before the queue responded");
      end
    end
    queue_full = 1'b0;
    check_read(A_INT_STATUS);

    // A strobe clear refuses word 3 and is ignored on words 0 to 2
    check_write(A_CMD_WORD3, $urandom, 4'b0111);
    check_write(A_CMD_WORD0, 32'hFFFF_FFFF, 4'b0001);
    check_write(A_CMD_WORD3, $urandom);
    check_write(A_INT_STATUS, 32'h7FFF);
    command_at_once = 1'b0;
  endtask

  task automatic test_window();
    // Auto-increment across the wrap
    check_write(A_CH_SELECT, 5);
    check_write(A_CH_WORD, 60);
    for (int n = 0; n < 8; n++) check_write(A_CH_DATA, $urandom);
    check_read(A_CH_WORD);
    check_write(A_CH_WORD, 60);
    for (int n = 0; n < 8; n++) check_read(A_CH_DATA);

    // Byte strobes by read, merge and write
    for (int n = 0; n < 8; n++) begin
      check_write(A_CH_WORD, n);
      check_write(A_CH_DATA, $urandom, 4'($urandom));
      check_write(A_CH_WORD, n);
      check_read(A_CH_DATA);
    end

    // Active channel refuses writes, reads still work
    channel_active[9] = 1'b1;
    check_write(A_CH_SELECT, 9);
    check_write(A_CH_WORD, 0);
    check_write(A_CH_DATA, $urandom);
    check_write(A_CH_DATA, $urandom, 4'b0010);
    check_read(A_CH_DATA);
    check_read(A_CH_WORD);
    channel_active[9] = 1'b0;

    window_at_once = 1'b1;
    for (int n = 0; n < 6; n++) begin
      check_write(A_CH_DATA, $urandom, (n % 2 == 0) ? 4'hF : 4'b1001);
      check_read(A_CH_DATA);
    end
    window_at_once = 1'b0;
  endtask

  task automatic test_tables();
    for (int e = 0; e < BANDWIDTH_ENTRIES; e++) begin
      check_write(A_BW_SELECT, e);
      for (int w = 0; w < BANDWIDTH_WORDS; w++) check_write(A_BW_DATA, $urandom);
    end
    check_write(A_BW_SELECT, 32'h0000_0053);
    for (int n = 0; n < 10; n++) check_read(A_BW_DATA);
    check_read(A_BW_SELECT);
    check_write(A_BW_DATA, $urandom, 4'b0100);
    check_write(A_BW_SELECT, 32'h0000_0063);
    check_read(A_BW_DATA);

    check_write(A_DOPPLER_INDEX, 0);
    for (int d = 0; d < DOPPLER_BINS_MAX; d++) check_write(A_DOPPLER_DATA, $urandom);
    check_read(A_DOPPLER_INDEX);
    for (int d = 0; d < 4; d++) check_read(A_DOPPLER_DATA);
    check_write(A_DOPPLER_INDEX, 62);
    for (int d = 0; d < 4; d++) check_read(A_DOPPLER_DATA);
    check_write(A_DOPPLER_DATA, $urandom, 4'b1000);
    check_read(A_DOPPLER_INDEX);
  endtask

  task automatic test_acq_lock();
    check_write(A_ACQ_SIZE, 32'h0012_0A0C);
    @(negedge clk);
    acq_busy = 1'b1;
    check_write(A_ACQ_SIZE, 32'h0001_0101);
    check_write(16'h0760, $urandom);
    check_write(A_DOPPLER_INDEX, 7);
    check_write(A_DOPPLER_DATA, $urandom);
    check_write(A_ACQ_CTRL, 32'h0000_0115);
    check_write(A_ACQ_CTRL, 32'h0000_0002);
    check_read(A_ACQ_SIZE);
    check_read(A_DOPPLER_INDEX);
    check_read(A_DOPPLER_DATA);
    check_read(16'h0704);
    @(negedge clk);
    acq_busy = 1'b0;
    check_write(A_ACQ_CTRL, 32'h0000_0003, 4'b0001);
    check_read(A_ACQ_CTRL);
  endtask

  task automatic test_pulses();
    check_write(A_ENG_CLEAR, 1);
    check_write(A_ENG_CLEAR, 1, 4'b0001);
    check_write(A_ENG_CLEAR, 2);
    check_write(A_TIC_CTRL, 32'h3);
    check_write(A_TIC_CTRL, 32'h2, 4'b0001);
    check_write(A_TIC_NEXT_HI, $urandom);
    check_write(A_TIC_NEXT_HI, $urandom, 4'b0010);
    check_write(A_PPS_START_HI, $urandom);
    check_write(A_PPS_STEP, 32'hFFFF_FF00);
    check_write(A_PPS_STEP, 32'h0000_0001, 4'b0011);
    check_write(A_LOAD_CTRL, 32'h3);
    check_write(A_LOAD_CTRL, 32'h1, 4'b0001);
    check_write(A_LOAD_CTRL, 32'h1);
    @(negedge clk);
    load_busy = 1'b1;
    check_write(A_LOAD_CTRL, 32'h3);
    check_read(A_LOAD_STATUS);
    @(negedge clk);
    load_busy = 1'b0;
    check_read(A_PPS_STEP);
    check_read(A_LOAD_CTRL);
  endtask

  task automatic test_latches();
    for (int n = 0; n < 4; n++) begin
      randomize_status();
      @(negedge clk);
      check_read(A_LATEST_LO);
      randomize_status();
      @(negedge clk);
      check_read(A_LATEST_HI);
      check_read(A_LATEST_LO);
      check_read(A_LATEST_HI);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        check_read(engine_address(e, 0));
        randomize_status();
        @(negedge clk);
        check_read(engine_address(e, 4));
        check_read(engine_address(e, 8));
        check_read(engine_address(e, 12));
        check_read(engine_address(e, 0));
      end
    end
  endtask

  task automatic test_interrupts();
    for (int source = 0; source < 15; source++) begin
      logic [14:0] bit_mask = 15'(1 << source);
      check_write(A_INT_MASK, 0);
      if (source == 9) begin
        check_write(ring_address(source % 4, 'h0C), 1);
        pulse_sources('0, 4'(1 << (source % 4)));
        check_read(ring_address(source % 4, 'h18));
        check_read(ring_address(source % 4, 'h0C));
        check_write(ring_address(source % 4, 'h18), 1, 4'b0001);
        check_read(ring_address(source % 4, 'h18));
        check_write(ring_address(source % 4, 'h18), 1);
        check_read(ring_address(source % 4, 'h18));
      end else if (source == 13) begin
        queue_full = 1'b1;
        check_write(A_CMD_WORD3, $urandom);
        queue_full = 1'b0;
      end else begin
        pulse_sources(bit_mask, '0);
      end
      check_read(A_INT_STATUS);
      check_irq();
      check_write(A_INT_MASK, ~32'(bit_mask));
      repeat (3) @(negedge clk);
      check_irq();
      check_write(A_INT_MASK, 32'(bit_mask));
      repeat (3) @(negedge clk);
      check_irq();
      if (!(irq_ring || irq_acq || irq_time || irq_error)) begin
        fail($sformatf("no interrupt output for source %0d", source));
      end
      check_write(A_INT_STATUS, 32'(bit_mask), 4'b0011);
      repeat (3) @(negedge clk);
      check_irq();
      check_write(A_INT_STATUS, 32'(bit_mask));
      repeat (3) @(negedge clk);
      check_irq();
      check_read(A_INT_STATUS);
    end
    pulse_sources(15'h4000, '0);
    check_read(A_LOAD_STATUS);
    check_write(A_LOAD_STATUS, 2);
    check_read(A_LOAD_STATUS);
    check_write(A_INT_STATUS, 32'hFFFF_FFFF);
  endtask

  // A source pulse is offered at every cycle around the W1C of its bit. The
  // clear takes effect at cycle c, found from the irq_time output, whose
  // delay after the status bit is measured first. A pulse at or after c must
  // leave the bit set.
  task automatic test_clear_race();
    int unsigned       start;
    int                delay;
    int                clear_offset;
    logic        [1:0] response;
    result_t           result;
    backpressure_percent = 0;
    check_write(A_INT_MASK, 32'h0000_0020);

    @(negedge clk);
    start = cycle;
    source_pulse[5] = 1'b1;
    @(negedge clk);
    source_pulse[5] = 1'b0;
    while (!irq_time) @(negedge clk);
    delay = int'(cycle - start);
    model_sources(15'h0020, '0);

    start = cycle;
    fork
      write_now(A_INT_STATUS, 32'h20, result);
      begin
        while (irq_time) @(negedge clk);
        clear_offset = int'(cycle - start) - delay;
      end
    join
    model_write(A_INT_STATUS, 32'h20, 4'hF, response);
    repeat (4) @(negedge clk);

    for (int offset = clear_offset - 3; offset <= clear_offset + 3; offset++) begin
      pulse_sources(15'h0020, '0);
      start = cycle;
      fork
        write_now(A_INT_STATUS, 32'h20, result);
        begin
          while (int'(cycle - start) < offset) @(negedge clk);
          source_pulse[5] = 1'b1;
          @(negedge clk);
          source_pulse[5] = 1'b0;
        end
      join
      repeat (4) @(negedge clk);
      int_status_model[5] = (offset >= clear_offset);
      check_read(A_INT_STATUS);
      check_irq();
      check_write(A_INT_STATUS, 32'h20);
    end
    backpressure_percent = 30;
  endtask

  task automatic test_random_traffic(input int accesses);
    for (int n = 0; n < accesses; n++) begin
      logic [15:0] address;
      int          pick = $urandom_range(99);
      if (pick < 85) begin
        address = registers[$urandom_range(0, registers.size()-1)].address;
      end else if (pick < 93) begin
        address = holes[$urandom_range(0, holes.size()-1)];
      end else begin
        address = 16'($urandom);
      end
      address |= 16'($urandom_range(0, 3));

      if ($urandom_range(99) < 10) begin
        @(negedge clk);
        randomize_status();
        acq_busy  = ($urandom_range(99) < 20);
        load_busy = ($urandom_range(99) < 20);
        for (int c = 0; c < CHANNELS_MAX; c++) channel_active[c] = ($urandom_range(99) < 30);
        queue_full      = ($urandom_range(99) < 30);
        command_at_once = ($urandom_range(99) < 30);
        window_at_once  = ($urandom_range(99) < 30);
      end
      if ($urandom_range(99) < 5) begin
        pulse_sources(15'($urandom) & 15'h5DFF, ($urandom_range(99) < 20) ? 4'($urandom) : 4'h0);
        check_irq();
      end

      if ($urandom_range(99) < 50) begin
        logic [31:0] data = $urandom;
        logic [ 3:0] strobe = ($urandom_range(99) < 70) ? 4'hF : 4'($urandom);
        check_write(address, data, strobe);
      end else begin
        check_read(address);
      end
      check_irq();
    end
    acq_busy   = 1'b0;
    load_busy  = 1'b0;
    queue_full = 1'b0;
    foreach (channel_active[c]) channel_active[c] = 1'b0;
  endtask

  // A request is left open and the core is reset under it. The manager
  // drops the request at the first reset edge.
  task automatic open_and_reset(input request_t request, input string what, input bit write_first);
    result_t result;
    check_write(A_INT_MASK, 32'h7FFF);
    pulse_sources(15'h5DFF, 4'hF);
    requests.push_back(request);
    requests_posted++;
    repeat (12) @(negedge clk);
    if (results.size() != 0) fail($sformatf("%s completed before the reset", what));
    reset_cycles(3);
    if (results.size() != 1) begin
      fail($sformatf("%s not dropped by the reset", what));
    end else begin
      results_taken++;
      result = results.pop_front();
      if (!result.aborted) fail($sformatf("%s completed during the reset", what));
    end
    pushed.delete();
    command_hold = 1'b0;
    window_hold  = 1'b0;
    test_first_cycle_access($sformatf("a reset with %s", what), write_first);
    check_read(16'h0104);
    check_outputs();
    check_pulses();
  endtask

  task automatic test_reset_in_transfer();
    request_t request;

    check_write(16'h0104, 32'h0000_0777);
    request            = write_request(A_SCRATCH, 32'hA5A5_0001, 4'hF, 0);
    request.data_delay = -1;
    request.check      = 1'b0;
    open_and_reset(request, "the write data outstanding", 1'b0);

    check_write(16'h0104, 32'h0000_0777);
    request               = write_request(A_SCRATCH, 32'hA5A5_0002, 4'hF, 0);
    request.check         = 1'b0;
    request.hold_response = 1'b1;
    open_and_reset(request, "a write response stalled", 1'b1);

    check_write(16'h0104, 32'h0000_0777);
    request               = read_request(A_SCRATCH);
    request.hold_response = 1'b1;
    request.check         = 1'b0;
    open_and_reset(request, "a read response stalled", 1'b0);

    check_write(16'h0104, 32'h0000_0777);
    check_write(A_CMD_WORD0, 32'h0000_0502);
    command_hold  = 1'b1;
    request       = write_request(A_CMD_WORD3, 32'h0, 4'hF, 0);
    request.check = 1'b0;
    open_and_reset(request, "a command push open", 1'b1);

    check_write(16'h0104, 32'h0000_0777);
    window_hold   = 1'b1;
    request       = read_request(A_CH_DATA);
    request.check = 1'b0;
    open_and_reset(request, "a window access open", 1'b0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors                = 0;
    rst_n                 = 1'b0;
    axil.awvalid          = 1'b0;
    axil.awaddr           = '0;
    axil.awprot           = '0;
    axil.wvalid           = 1'b0;
    axil.wdata            = '0;
    axil.wstrb            = '0;
    axil.bready           = 1'b0;
    axil.arvalid          = 1'b0;
    axil.araddr           = '0;
    axil.arprot           = '0;
    axil.rready           = 1'b0;
    source_pulse          = '0;
    ring_error_pulse      = '0;
    queue_full            = 1'b0;
    command_hold          = 1'b0;
    command_at_once       = 1'b0;
    command_ready_percent = 60;
    window_hold           = 1'b0;
    window_at_once        = 1'b0;
    window_ready_percent  = 60;
    backpressure_percent  = 30;
    max_delay             = 3;
    for (int k = 0; k < CHANNELS_MAX * 64; k++) begin
      window_memory[k] = window_initial(k);
      window_model[k]  = window_initial(k);
    end
    foreach (channel_active[c]) channel_active[c] = 1'b0;
    reset_status();
    build_map();
    build_holes();

    @(negedge clk);
    reset_cycles(4);
    test_first_cycle_access("the first reset", 1'b0);
    reset_cycles(2);
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_same_cycle();
    test_orders();
    test_commands();
    test_window();
    test_tables();
    test_acq_lock();
    test_pulses();
    randomize_status();
    @(negedge clk);
    foreach (registers[i]) begin
      if (registers[i].access != ACCESS_WINDOW) check_read(registers[i].address);
    end
    test_latches();
    test_interrupts();
    test_clear_race();
    test_random_traffic(RANDOM_ACCESSES);
    test_reset_in_transfer();
    reset_status();
    test_random_traffic(RANDOM_ACCESSES / 4);

    repeat (10) @(negedge clk);
    if (errors == 0) begin
      $display("PASS tb_regs: %0d registers, %0d cycles", registers.size(), cycle);
      $finish;
    end else begin
      $display("FAIL tb_regs: %0d errors", errors);
      $fatal(1, "tb_regs: %0d errors", errors);
    end
  end

endmodule
