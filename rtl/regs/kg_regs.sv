// ============================================================================
// kg_regs.sv : register file, command front end and interrupts
// ============================================================================

module kg_regs
  import kg_pkg::*;
  import kg_regs_pkg::*;
#(
    parameter int NUM_CHANNELS   = DEFAULT_CHANNELS,
    parameter int NUM_ENGINES    = DEFAULT_ENGINES,
    parameter int NUM_LANES      = DEFAULT_LANES,
    parameter int FFT_MAX_POINTS = DEFAULT_FFT_POINTS
) (
    input logic clk,
    input logic rst_n,

    kg_if_axil.subordinate axil,

    // Sample path
    output ingest_cfg_t           ingest_cfg,
    input  ingest_status_t        ingest_status,
    input  ingest_event_t         ingest_event,
    output dfe_cfg_t              dfe_cfg,
    output mitig_cfg_t            mitig_cfg,
    input  mitig_status_t         mitig_status,
           kg_if_ring_status.sink ring_status,

    // Scheduler and commands
    input sched_status_t sched_status,
    output logic engine_clear,
    input logic overrun_event,
    kg_if_command.registers command,
    kg_if_window.registers channel_window,
    output logic [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table,
    output logic [DOPPLER_BINS_MAX-1:0][31:0] doppler_list,

    // DMA
    output ring_cfg_t    [RINGS-1:0] ring_cfg,
    input  ring_status_t [RINGS-1:0] ring_status_in,
    input  logic         [RINGS-1:0] ring_progress,
    input  logic         [RINGS-1:0] ring_error,
    output logic         [RINGS-1:0] ring_irq_clear,
    output load_cfg_t                load_cfg,
    output logic                     load_start,
    input  logic                     load_busy,
    input  logic                     load_error,

    // Acquisition
    output acq_cfg_t    acq_cfg,
    output logic        acq_start,
    output logic        acq_abort,
    input  acq_status_t acq_status,
    input  logic        acq_done,

    // Time
    output time_cfg_t     time_cfg,
    output time_command_t time_command,
    input  time_status_t  time_status,
    input  logic          tic_done,
    input  logic          event_tag,
    input  logic          pps_edge,

    // Interrupts
    output logic irq_ring,
    output logic irq_acq,
    output logic irq_time,
    output logic irq_error
);

  logic acq_busy;

  assign acq_busy = acq_status.busy;

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam logic [31:0] ID_VALUE = 32'h4B47_0100;
  localparam logic [31:0] BUILD_VALUE = {
    12'd0, 4'($clog2(FFT_MAX_POINTS)), 4'(NUM_LANES), 1'b0, 3'(NUM_ENGINES), 8'(NUM_CHANNELS)
  };

  localparam int BW_ENTRY_W = $clog2(BANDWIDTH_ENTRIES);
  localparam int BW_WORD_W = $clog2(BANDWIDTH_WORDS);
  localparam int DOPPLER_W = $clog2(DOPPLER_BINS_MAX);
  localparam int WINDOW_WORD_W = 6;

  // ==========================================================================
  // Front end
  // ==========================================================================

  logic                   access_valid;
  logic                   access_write;
  logic [AXIL_ADDR_W-1:0] access_address;
  logic [           31:0] access_wdata;
  logic [            3:0] access_strobe;
  logic                   access_done;
  logic                   access_error;
  logic [           31:0] access_rdata;

  kg_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .axil          (axil),
      .access_valid  (access_valid),
      .access_write  (access_write),
      .access_address(access_address),
      .access_wdata  (access_wdata),
      .access_strobe (access_strobe),
      .access_done   (access_done),
      .access_error  (access_error),
      .access_rdata  (access_rdata)
  );

  // ==========================================================================
  // Decode stage
  // ==========================================================================

  logic                    decode_valid_q;
  logic                    decode_write_q;
  logic     [        31:0] decode_wdata_q;
  logic     [         3:0] decode_strobe_q;
  logic     [RW_COUNT-1:0] rw_hit_q;
  special_e                special_q;
  logic     [         5:0] index_q;

  kg_regs_decode #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .access_valid  (access_valid),
      .access_write  (access_write),
      .access_address(access_address),
      .access_wdata  (access_wdata),
      .access_strobe (access_strobe),
      .decode_valid  (decode_valid_q),
      .decode_write  (decode_write_q),
      .decode_wdata  (decode_wdata_q),
      .decode_strobe (decode_strobe_q),
      .rw_hit        (rw_hit_q),
      .special       (special_q),
      .index         (index_q)
  );

  // ==========================================================================
  // Execute stage
  // ==========================================================================

  logic execute_write;
  logic execute_read;
  logic full_strobe;

  assign execute_write = decode_valid_q && decode_write_q;
  assign execute_read  = decode_valid_q && !decode_write_q;
  assign full_strobe   = (decode_strobe_q == 4'hF);

  // Plain registers
  logic [        31:0] rw_q     [RW_COUNT];
  logic [RW_COUNT-1:0] rw_write;

  for (genvar i = 0; i < RW_COUNT; i++) begin : gen_rw
    // Writes to the acquisition settings are dropped while a job runs
    localparam bit ACQ_LOCKED = (i > RW_ACQ_CTRL) && (i < RW_TIC_CTRL);
    localparam bit IS_RING_CTRL = (i >= RW_RING) && (i < RW_RING + RINGS * RING_FIELDS) &&
        ((i - RW_RING) % RING_FIELDS == RING_CTRL);
    localparam int RING_INDEX = IS_RING_CTRL ? (i - RW_RING) / RING_FIELDS : 0;

    assign rw_write[i] = execute_write && rw_hit_q[i] && !(ACQ_LOCKED && acq_busy);

    if (IS_RING_CTRL) begin : gen_ring_ctrl
      // A write error disables the ring, also against a write in the same cycle
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rw_q[i] <= RW_MAP[i].reset_value;
        end else if (ring_error[RING_INDEX]) begin
          rw_q[i] <= '0;
        end else if (rw_write[i]) begin
          rw_q[i] <= merge_bytes(rw_q[i], decode_wdata_q, decode_strobe_q) & RW_MAP[i].mask;
        end
      end
    end else begin : gen_plain
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rw_q[i] <= RW_MAP[i].reset_value;
        end else if (rw_write[i]) begin
          rw_q[i] <= merge_bytes(rw_q[i], decode_wdata_q, decode_strobe_q) & RW_MAP[i].mask;
        end
      end
    end
  end

  // Latched high words
  logic [           31:0]                   latest_high_q;
  logic [ENGINES_MAX-1:0][OCCUPANCY_W-33:0] busy_high_q;
  logic [ENGINES_MAX-1:0][            31:0] total_low_q;
  logic [ENGINES_MAX-1:0][OCCUPANCY_W-33:0] total_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latest_high_q <= '0;
      busy_high_q   <= '0;
      total_low_q   <= '0;
      total_high_q  <= '0;
    end else begin
      if (execute_read && special_q == SPECIAL_LATEST_LO) begin
        latest_high_q <= ingest_status.latest_count[63:32];
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (execute_read && special_q == SPECIAL_ENG_BUSY_LO && index_q[1:0] == 2'(e)) begin
          busy_high_q[e]  <= sched_status.busy[e][OCCUPANCY_W-1:32];
          total_low_q[e]  <= sched_status.total[e][31:0];
          total_high_q[e] <= sched_status.total[e][OCCUPANCY_W-1:32];
        end
      end
    end
  end

  // Command words
  logic [2:0][31:0] command_word_q;
  logic             command_write;
  logic             command_start;

  assign command_write = execute_write && special_q == SPECIAL_CMD_WORD && full_strobe;
  assign command_start = command_write && index_q[1:0] == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_word_q <= '0;
    end else begin
      for (int w = 0; w < 3; w++) begin
        if (command_write && index_q[1:0] == 2'(w)) begin
          command_word_q[w] <= decode_wdata_q;
        end
      end
    end
  end


  // Channel window
  logic [WINDOW_WORD_W-1:0] channel_word_q;
  logic                     window_start;
  logic                     window_advance;

  assign window_start = decode_valid_q && special_q == SPECIAL_CH_DATA;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_word_q <= '0;
    end else if (window_advance) begin
      channel_word_q <= channel_word_q + 1'b1;
    end else if (execute_write && special_q == SPECIAL_CH_WORD && decode_strobe_q[0]) begin
      channel_word_q <= decode_wdata_q[WINDOW_WORD_W-1:0];
    end
  end

  // Bandwidth table and Doppler list
  logic [BW_ENTRY_W-1:0] bw_entry_q;
  logic [ BW_WORD_W-1:0] bw_word_q;
  logic [          31:0] bw_read_q;
  logic [ DOPPLER_W-1:0] doppler_index_q;
  logic [          31:0] doppler_read_q;

  kg_regs_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .decode_valid   (decode_valid_q),
      .decode_write   (decode_write_q),
      .execute_read   (execute_read),
      .execute_write  (execute_write),
      .special        (special_q),
      .decode_wdata   (decode_wdata_q),
      .decode_strobe  (decode_strobe_q),
      .acq_busy       (acq_busy),
      .bw_entry       (bw_entry_q),
      .bw_word        (bw_word_q),
      .bw_rdata       (bw_read_q),
      .bandwidth_table(bandwidth_table),
      .doppler_index  (doppler_index_q),
      .doppler_rdata  (doppler_read_q),
      .doppler_list   (doppler_list)
  );

  // Pulses and sticky flags
  logic                   engine_clear_q;
  logic                   load_start_q;
  logic                   load_target_q;
  logic                   load_error_q;
  logic                   acq_start_q;
  logic                   acq_abort_q;
  logic                   tic_arm_q;
  logic                   tic_now_q;
  logic                   refused_clear_q;
  logic                   pps_arm_q;
  logic                   pps_step_q;
  logic [           31:0] pps_step_value_q;
  logic [      RINGS-1:0] ring_error_q;
  logic [      RINGS-1:0] ring_irq_clear_q;
  logic [INT_SOURCES-1:0] int_clear;
  logic                   load_write;

  assign load_write = execute_write && special_q == SPECIAL_LOAD_CTRL && full_strobe && !load_busy;
  assign int_clear  = (execute_write && special_q == SPECIAL_INT_STATUS && full_strobe) ?
      decode_wdata_q[INT_SOURCES-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_clear_q   <= 1'b0;
      load_start_q     <= 1'b0;
      load_target_q    <= 1'b0;
      load_error_q     <= 1'b0;
      acq_start_q      <= 1'b0;
      acq_abort_q      <= 1'b0;
      tic_arm_q        <= 1'b0;
      tic_now_q        <= 1'b0;
      refused_clear_q  <= 1'b0;
      pps_arm_q        <= 1'b0;
      pps_step_q       <= 1'b0;
      pps_step_value_q <= '0;
      ring_error_q     <= '0;
      ring_irq_clear_q <= '0;
    end else begin
      engine_clear_q   <= execute_write && special_q == SPECIAL_ENG_CLEAR && full_strobe &&
          decode_wdata_q[0];
      acq_start_q <= execute_write && rw_hit_q[RW_ACQ_CTRL] && full_strobe && decode_wdata_q[0];
      acq_abort_q <= execute_write && rw_hit_q[RW_ACQ_CTRL] && full_strobe && decode_wdata_q[1];
      tic_now_q <= execute_write && rw_hit_q[RW_TIC_CTRL] && full_strobe && decode_wdata_q[1];
      tic_arm_q <= rw_write[RW_TIC_NEXT_HI];
      refused_clear_q <= execute_write && special_q == SPECIAL_TIC_STATUS && full_strobe &&
          decode_wdata_q[16];
      pps_arm_q <= rw_write[RW_PPS_START_HI];
      pps_step_q <= execute_write && special_q == SPECIAL_PPS_STEP && full_strobe;
      load_start_q <= load_write && decode_wdata_q[0];
      ring_irq_clear_q <= int_clear[INT_RING0+:RINGS];

      if (execute_write && special_q == SPECIAL_PPS_STEP && full_strobe) begin
        pps_step_value_q <= decode_wdata_q;
      end
      if (load_write) begin
        load_target_q <= decode_wdata_q[1];
      end

      // Set wins over a clear in the same cycle
      if (execute_write && special_q == SPECIAL_LOAD_STATUS && full_strobe &&
          decode_wdata_q[1]) begin
        load_error_q <= 1'b0;
      end
      if (load_error) begin
        load_error_q <= 1'b1;
      end
      for (int r = 0; r < RINGS; r++) begin
        if (execute_write && special_q == SPECIAL_RING_STATUS && full_strobe && decode_wdata_q[0] &&
            index_q[1:0] == 2'(r)) begin
          ring_error_q[r] <= 1'b0;
        end
        if (ring_error[r]) begin
          ring_error_q[r] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Indirect accesses
  // ==========================================================================

  logic        indirect_done;
  logic        indirect_error;
  logic [31:0] indirect_rdata;
  logic        command_refused;

  kg_regs_indirect u_indirect (
      .clk            (clk),
      .rst_n          (rst_n),
      .command_start  (command_start),
      .command_value  ({decode_wdata_q, command_word_q}),
      .window_start   (window_start),
      .window_write   (decode_write_q),
      .window_select  (rw_q[RW_CH_SELECT][CHANNEL_W-1:0]),
      .window_word    (channel_word_q),
      .window_wdata   (decode_wdata_q),
      .window_strobe  (decode_strobe_q),
      .command        (command),
      .channel_window (channel_window),
      .done           (indirect_done),
      .error          (indirect_error),
      .rdata          (indirect_rdata),
      .window_advance (window_advance),
      .command_refused(command_refused)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  logic [INT_SOURCES-1:0] int_source;
  logic [INT_SOURCES-1:0] int_status;

  always_comb begin
    int_source                   = '0;
    int_source[INT_RING0+:RINGS] = ring_progress;
    int_source[INT_ACQ_DONE]     = acq_done;
    int_source[INT_TIC_DONE]     = tic_done;
    int_source[INT_EVENT]        = event_tag;
    int_source[INT_PPS]          = pps_edge;
    int_source[INT_HISTOGRAM]    = ingest_event.histogram_done;
    int_source[INT_RING_ERROR]   = |ring_error;
    int_source[INT_OVERRUN]      = overrun_event;
    int_source[INT_CLOCK_LOST]   = ingest_event.clock_lost;
    int_source[INT_TIMEBASE]     = ingest_event.restart;
    int_source[INT_CMD_REFUSED]  = command_refused;
    int_source[INT_LOAD_ERROR]   = load_error;
  end

  kg_regs_irq u_irq (
      .clk      (clk),
      .rst_n    (rst_n),
      .source   (int_source),
      .clear    (int_clear),
      .mask     (rw_q[RW_INT_MASK][INT_SOURCES-1:0]),
      .status   (int_status),
      .irq_ring (irq_ring),
      .irq_acq  (irq_acq),
      .irq_time (irq_time),
      .irq_error(irq_error)
  );

  // ==========================================================================
  // Read data
  // ==========================================================================

  logic               [31:0]                                  rw_rdata;
  logic               [31:0]                                  special_rdata;
  logic                                                       mapped;

  // Per-band status padded to four entries for the two-bit index
  logic               [ 3:0][HIST_BINS-1:0][HIST_COUNT_W-1:0] histogram;
  mitig_band_status_t [ 3:0]                                  mitig_band_status;
  logic               [ 3:0][         31:0]                   newest_low;

  always_comb begin
    histogram         = '0;
    mitig_band_status = '0;
    newest_low        = '0;
    for (int b = 0; b < BANDS; b++) begin
      histogram[b]         = ingest_status.histogram[b];
      mitig_band_status[b] = mitig_status[b];
      newest_low[b]        = ring_status.newest[b][31:0];
    end
  end

  always_comb begin
    rw_rdata = '0;
    for (int i = 0; i < RW_COUNT; i++) begin
      rw_rdata = rw_rdata | (rw_hit_q[i] ? rw_q[i] : '0);
    end
  end

  always_comb begin
    special_rdata = '0;
    unique case (special_q)
      SPECIAL_ID: special_rdata = ID_VALUE;
      SPECIAL_BUILD: special_rdata = BUILD_VALUE;
      SPECIAL_SAMPLE_STATUS: begin
        special_rdata[31:16] = ingest_status.restarts;
        special_rdata[1]     = ingest_status.clock_lost;
        special_rdata[0]     = ingest_status.open;
      end
      SPECIAL_RESTART_LO: special_rdata = ingest_status.first_count[31:0];
      SPECIAL_RESTART_HI: special_rdata = ingest_status.first_count[63:32];
      SPECIAL_LATEST_LO: special_rdata = ingest_status.latest_count[31:0];
      SPECIAL_LATEST_HI: special_rdata = latest_high_q;
      SPECIAL_HIST_SEQUENCE: special_rdata[15:0] = ingest_status.histogram_sequence;
      SPECIAL_AGC_GAIN: special_rdata[15:0] = ingest_status.agc_gain;
      SPECIAL_HISTOGRAM: special_rdata[HIST_COUNT_W-1:0] = histogram[index_q[5:4]][index_q[3:0]];
      SPECIAL_MIT_POWER_IN: special_rdata = mitig_band_status[index_q[1:0]].power_in;
      SPECIAL_MIT_POWER_OUT: special_rdata = mitig_band_status[index_q[1:0]].power_out;
      SPECIAL_MIT_WINDOW: begin
        special_rdata[QUANT_COUNT_W-1:0] = mitig_band_status[index_q[1:0]].blank_count;
        special_rdata[16+:SCALE_W]       = mitig_band_status[index_q[1:0]].scale;
      end
      SPECIAL_MIT_SEQUENCE: special_rdata[15:0] = mitig_band_status[index_q[1:0]].window_sequence;
      SPECIAL_MIT_NOTCH_FREQ: special_rdata = mitig_band_status[index_q[1:0]].notch_frequency;
      SPECIAL_RING_NEWEST: special_rdata = newest_low[index_q[1:0]];
      SPECIAL_OVERRUN_COUNT: special_rdata = sched_status.overrun_count;
      SPECIAL_ACTIVE_CHANNELS: special_rdata[7:0] = sched_status.active_channels;
      SPECIAL_ENG_BUSY_LO: special_rdata = sched_status.busy[index_q[1:0]][31:0];
      SPECIAL_ENG_BUSY_HI: special_rdata[OCCUPANCY_W-33:0] = busy_high_q[index_q[1:0]];
      SPECIAL_ENG_TOTAL_LO: special_rdata = total_low_q[index_q[1:0]];
      SPECIAL_ENG_TOTAL_HI: special_rdata[OCCUPANCY_W-33:0] = total_high_q[index_q[1:0]];
      SPECIAL_CMD_LEVEL: special_rdata[8:0] = sched_status.command_level;
      SPECIAL_CMD_REFUSED: special_rdata = sched_status.command_refused;
      SPECIAL_CH_WORD: special_rdata[WINDOW_WORD_W-1:0] = channel_word_q;
      SPECIAL_BW_SELECT: begin
        special_rdata[BW_ENTRY_W-1:0] = bw_entry_q;
        special_rdata[4+:BW_WORD_W]   = bw_word_q;
      end
      SPECIAL_BW_DATA: special_rdata = bw_read_q;
      SPECIAL_ACQ_STATUS: begin
        special_rdata[23:16] = acq_status.result;
        special_rdata[15:8]  = acq_status.job_number;
        special_rdata[0]     = acq_status.busy;
      end
      SPECIAL_ACQ_CYCLES: special_rdata = acq_status.cycles;
      SPECIAL_ACQ_FIRST_LO: special_rdata = acq_status.first_count[31:0];
      SPECIAL_ACQ_FIRST_HI: special_rdata = acq_status.first_count[63:32];
      SPECIAL_DOPPLER_INDEX: special_rdata[DOPPLER_W-1:0] = doppler_index_q;
      SPECIAL_DOPPLER_DATA: special_rdata = doppler_read_q;
      SPECIAL_TIC_STATUS: begin
        special_rdata[16]   = time_status.tic_refused;
        special_rdata[15:8] = time_status.tic_number;
        special_rdata[2]    = time_status.tic_armed;
        special_rdata[1:0]  = time_status.tic_pending;
      end
      SPECIAL_EVENT_STATUS: begin
        special_rdata[31:16] = time_status.pps_dropped;
        special_rdata[15:0]  = time_status.events_dropped;
      end
      SPECIAL_RING_WRITE:
      special_rdata[RING_PTR_W-1:0] = ring_status_in[index_q[1:0]].write_pointer;
      SPECIAL_RING_STATUS: begin
        special_rdata[3:2] = ring_status_in[index_q[1:0]].error_response;
        special_rdata[1]   = ring_status_in[index_q[1:0]].full;
        special_rdata[0]   = ring_error_q[index_q[1:0]];
      end
      SPECIAL_RING_DISCARDED: special_rdata = ring_status_in[index_q[1:0]].discarded;
      SPECIAL_LOAD_STATUS: begin
        special_rdata[1] = load_error_q;
        special_rdata[0] = load_busy;
      end
      SPECIAL_INT_STATUS: special_rdata[INT_SOURCES-1:0] = int_status;
      default: ;
    endcase
  end

  assign mapped = (|rw_hit_q) || (special_q != SPECIAL_NONE);

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic        short_done_q;
  logic        short_error_q;
  logic [31:0] short_rdata_q;
  logic        long_start;

  assign long_start = command_start || window_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_done_q <= 1'b0;
    end else begin
      short_done_q <= decode_valid_q && !long_start;
    end
  end

  // A push with a strobe clear is refused without reaching the queue
  always_ff @(posedge clk) begin
    if (decode_valid_q) begin
      short_error_q <= !mapped || (execute_write && special_q == SPECIAL_CMD_WORD &&
                                   index_q[1:0] == 2'd3 && !full_strobe);
      short_rdata_q <= (execute_read && mapped) ? (rw_rdata | special_rdata) : '0;
    end
  end

  assign access_done  = short_done_q || indirect_done;
  assign access_error = short_done_q ? short_error_q : indirect_error;
  assign access_rdata = short_done_q ? short_rdata_q : indirect_rdata;

  // ==========================================================================
  // Configuration outputs
  // ==========================================================================

  kg_regs_config u_config (
      .rw_q       (rw_q),
      .load_target(load_target_q),
      .ingest_cfg (ingest_cfg),
      .dfe_cfg    (dfe_cfg),
      .mitig_cfg  (mitig_cfg),
      .ring_cfg   (ring_cfg),
      .load_cfg   (load_cfg),
      .acq_cfg    (acq_cfg),
      .time_cfg   (time_cfg)
  );

  assign time_command.refused_clear  = refused_clear_q;
  assign time_command.tic_arm        = tic_arm_q;
  assign time_command.tic_now        = tic_now_q;
  assign time_command.pps_arm        = pps_arm_q;
  assign time_command.pps_step       = pps_step_q;
  assign time_command.pps_step_value = pps_step_value_q;

  assign engine_clear                = engine_clear_q;
  assign load_start                  = load_start_q;
  assign acq_start                   = acq_start_q;
  assign acq_abort                   = acq_abort_q;
  assign ring_irq_clear              = ring_irq_clear_q;

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // Fields that no register shows, kept for the other units
  logic unused;
  assign unused = ^{
    ring_status.newest,
    ring_status.valid,
    ring_status.writing_valid,
    ring_status.writing,
    ring_status.complete,
    axil.awprot,
    axil.arprot
  };

endmodule
