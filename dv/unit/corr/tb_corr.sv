// ============================================================================
// tb_corr.sv : correlator engine testbench against the C channel reference
// ============================================================================

module tb_corr;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;

  parameter int NUM_LANES = 8;

  localparam int CHANNELS = 4;
  localparam int CYCLE_BUDGET = 400000;
  localparam int RECORD_WORDS = 16;
  localparam int STATE_WORDS = 48;
  localparam int UPDATE_WORDS = 24;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void cref_seed(input int seed);
  import "DPI-C" function int cref_sample(
    input int band,
    input longint index
  );
  import "DPI-C" function int unsigned cref_codemem(
    input int word,
    input int part
  );
  import "DPI-C" function void cref_channel(
    input int ch,
    input int band,
    input int length,
    input int periods,
    input int modulation,
    input int data_enable,
    input int dump_enable
  );
  import "DPI-C" function void cref_component(
    input int ch,
    input int which,
    input int memory,
    input int feedback1,
    input int output1,
    input int init1,
    input int feedback2,
    input int output2,
    input int init2,
    input int base,
    input int secondary_length,
    input int secondary_word
  );
  import "DPI-C" function void cref_start(
    input int ch,
    input longint n0,
    input int e0,
    input int period,
    input int chip,
    input int secondary,
    input int unsigned fraction,
    input int unsigned carrier_phase,
    input int carrier_cycles,
    input int unsigned code_rate,
    input int carrier_rate,
    input int ve,
    input int e,
    input int l,
    input int vl
  );
  import "DPI-C" function void cref_command(
    input int ch,
    input int epoch,
    input int kind,
    input longint value
  );
  import "DPI-C" function void cref_tic(
    input int ch,
    input longint sample
  );
  import "DPI-C" function int cref_run(
    input int ch,
    input longint end_sample
  );
  import "DPI-C" function int cref_pop(
    input int ch,
    output int unsigned words[RECORD_WORDS]
  );
  import "DPI-C" function int cref_flags(input int ch);
  import "DPI-C" function void cref_state(
    input int ch,
    output int unsigned words[STATE_WORDS]
  );
  import "DPI-C" function longint cref_slew_sample(
    input int ch,
    input longint end_sample
  );
  import "DPI-C" function void cref_last_slew(
    input int ch,
    output int quotient,
    output int secondary
  );
  import "DPI-C" function int cref_update(
    input int ch,
    input int epoch,
    output int unsigned words[UPDATE_WORDS]
  );

  localparam int CMD_CODE_RATE = 1;
  localparam int CMD_CARRIER_RATE = 2;
  localparam int CMD_SLEW = 3;
  localparam int CMD_TAPS = 4;
  localparam int CMD_STOP = 5;

  // ==========================================================================
  // Clock, reset and interfaces
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   busy;
  longint cycle = 0;

  always #0.87 clk = !clk;

  kg_if_timebase timebase ();
  kg_if_dispatch dispatch ();
  kg_if_ring_read ring ();
  kg_if_ring_status ring_status ();
  kg_if_codemem codemem ();
  kg_if_record #(.BEATS(RECORD_BEATS)) dumps ();
  kg_if_writeback writeback ();

  kg_corr #(
      .NUM_LANES   (NUM_LANES),
      .ENGINE_INDEX(0)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .timebase   (timebase),
      .dispatch   (dispatch),
      .ring       (ring),
      .ring_status(ring_status),
      .codemem    (codemem),
      .dumps      (dumps),
      .writeback  (writeback),
      .busy       (busy)
  );

  int errors = 0;
  int stall_percent = 20;
  string mode = "random";
  bit debug = 1'b0;
  int seed = 1;

  // Full code rate and slews whose fraction is at least 5/8 chip, so that a
  // slew at an epoch end can carry the code a chip further
  bit fast_code = 1'b0;

  // Slew cases of +slew_case: wrap, min_epoch, start, stop, tic, block_end
  string slew_case = "";

  // Code-memory loads hold the port one cycle in four
  bit codemem_loads = 1'b0;

  // Long memory codes in the split mode
  bit split_memory = 1'b0;

  // TIC samples on the first and last word of a block, each lane in turn
  bit tic_edges = 1'b0;
  int tic_edge_count = 0;

  // Half of the block-end starts without a start fraction, so that the
  // start epoch is one block long and ends on the last sample of the START
  // job's block
  bit whole_start = 1'b0;

  // Modes whose epochs are 1,024 samples and start on a block's first sample
  function automatic bit aligned_mode();
    return (mode == "block_end") || (mode == "block_run") || (mode == "block_cost");
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors <= 200) $error("%0d: %s", cycle, message);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_BUDGET) begin
      $display("FAIL tb_corr: cycle budget of %0d spent (watchdog)", CYCLE_BUDGET);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    timebase.open        = 1'b1;
    timebase.first_count = '0;
    timebase.count       = '0;
  end

  // ==========================================================================
  // Ring model
  // ==========================================================================

  longint ring_block[BANDS][RING_SLOTS];
  longint ring_writing[BANDS];
  logic ring_ready_q;
  logic [1:0] ring_pipe_valid;
  logic [1:0][BAND_W-1:0] ring_pipe_band;
  logic [1:0][RING_WORD_ADDR_W-1:0] ring_pipe_word;

  function automatic logic [WORD_W-1:0] ring_word(input int band, input int address);
    logic [WORD_W-1:0] word;
    longint block = ring_block[band][address/BLOCK_WORDS];
    for (int lane = 0; lane < LANES_PER_WORD; lane++) begin
      word[8*lane+:8] =
          8'(cref_sample(band, block * BLOCK_SAMPLES + (address % BLOCK_WORDS) * 8 + lane));
    end
    return word;
  endfunction

  function automatic void ring_write_to(input int band, input longint block);
    while (ring_writing[band] < block) begin
      ring_writing[band]++;
      ring_block[band][ring_writing[band]%RING_SLOTS] = ring_writing[band];
    end
  endfunction

  assign ring.req_ready = ring_ready_q;

  always @(posedge clk) begin
    ring_ready_q       <= ($urandom_range(0, 99) >= stall_percent);
    ring_pipe_valid[0] <= ring.req_valid && ring.req_ready;
    ring_pipe_band[0]  <= ring.req_band;
    ring_pipe_word[0]  <= ring.req_word;
    ring_pipe_valid[1] <= ring_pipe_valid[0];
    ring_pipe_band[1]  <= ring_pipe_band[0];
    ring_pipe_word[1]  <= ring_pipe_word[0];
    ring.rsp_valid     <= ring_pipe_valid[1];
    ring.rsp_data      <= ring_word(ring_pipe_band[1], ring_pipe_word[1]);
    for (int band = 0; band < BANDS; band++) begin
      ring_status.valid[band]         <= 1'b1;
      ring_status.newest[band]        <= BLOCK_INDEX_W'(ring_writing[band]);
      ring_status.writing_valid[band] <= 1'b1;
      ring_status.writing[band]       <= BLOCK_INDEX_W'(ring_writing[band]);
      ring_status.complete[band]      <= 1'b0;
    end
  end

  // ==========================================================================
  // Code memory model
  // ==========================================================================

  // Read latency from +codemem_latency (default 3 cycles). A long latency
  // keeps many reads in flight, as a busy shared port can.
  localparam int CODEMEM_LATENCY_MAX = 40;

  int codemem_latency = 3;
  logic codemem_ready_q;
  logic [CODEMEM_LATENCY_MAX-1:0] codemem_pipe_valid;
  logic [CODEMEM_LATENCY_MAX-1:0][CODEMEM_ADDR_W-1:0] codemem_pipe_addr;

  initial begin
    void'($value$plusargs("codemem_latency=%d", codemem_latency));
    if (codemem_latency < 1 || codemem_latency > CODEMEM_LATENCY_MAX) begin
      $fatal(1, "tb_corr: codemem_latency %0d out of range", codemem_latency);
    end
  end

  assign codemem.req_ready = codemem_ready_q;

  always @(posedge clk) begin
    codemem_ready_q <= ($urandom_range(
        0, 99
    ) >= stall_percent) && !(codemem_loads && (cycle % 4 == 3));
    codemem_pipe_valid <= {
      codemem_pipe_valid[CODEMEM_LATENCY_MAX-2:0], codemem.req_valid && codemem.req_ready
    };
    codemem_pipe_addr <= {codemem_pipe_addr[CODEMEM_LATENCY_MAX-2:0], codemem.req_addr};
    codemem.rsp_valid <= codemem_pipe_valid[codemem_latency-1];
    for (int part = 0; part < 4; part++) begin
      codemem.rsp_rdata[32*part+:32] <=
          cref_codemem(int'(codemem_pipe_addr[codemem_latency-1]), part);
    end
  end

  // ==========================================================================
  // Channels
  // ==========================================================================

  chan_cfg_t   cfg                     [      CHANNELS];
  int          channel_count;
  longint      next_block              [      CHANNELS];
  longint      last_block              [      CHANNELS];
  longint      start_block             [      CHANNELS];
  bit          first_job               [      CHANNELS];
  bit          finished                [      CHANNELS];
  bit          held                    [      CHANNELS];
  bit          overrun_job             [      CHANNELS];
  longint      tic_sample              [      CHANNELS];
  bit          tic_pending             [      CHANNELS];
  int unsigned expected_state          [      CHANNELS] [STATE_WORDS];
  int          expected_flags          [      CHANNELS];
  int          jobs_sent = 0;
  int          jobs_done = 0;
  int          records_seen = 0;
  int          ring_off_dumps = 0;
  int          boundary_lanes          [LANES_PER_WORD];
  int          start_lanes             [LANES_PER_WORD];
  int          tic_lanes               [LANES_PER_WORD];
  int          slews = 0;
  int          slews_back = 0;
  int          slews_wrap_forward = 0;
  int          slews_wrap_back = 0;
  int          slews_lengthened = 0;
  int          slews_min_epoch = 0;
  int          rate_boundaries = 0;
  int          block_end_epochs = 0;
  int          block_end_stops = 0;
  int          held_starts = 0;
  int          late_block_jobs = 0;
  int          late_block_ends = 0;
  int          late_block_stops = 0;
  int          late_block_slews = 0;
  int          late_block_rates = 0;
  int          late_block_taps = 0;
  int          tic_held_samples = 0;
  int          tic_last_samples = 0;
  int          start_slews = 0;
  int          stop_slews = 0;
  int          tic_slews = 0;
  int          tic_on_slew = 0;
  int          tic_on_slew_lane0 = 0;
  longint      overrun_block = -1;
  int          restarts_left           [      CHANNELS];
  int          restart_cycle = -1;
  int          reset_cycle = -1;
  bit          mid_traffic_done = 1'b0;
  int          dropped_jobs = 0;
  int          overrun_channel = -1;

  // Resume point expected from the write-back of the overrun job
  chan_state_t overrun_context;
  bit          overrun_dumped = 1'b0;
  longint      overrun_dump_last;
  int unsigned overrun_dump_epoch;
  int          overrun_kept_dumps = 0;

  // Slew of the job in hand, sampled when its write-back arrives
  bit          slew_seen               [      CHANNELS];
  bit          slew_backward           [      CHANNELS];
  int          slew_wraps              [      CHANNELS];
  bit          slew_secondary_wrap     [      CHANNELS];
  bit          slew_lengthened         [      CHANNELS];

  covergroup cg_slew with function sample (bit backward, int wraps, bit secondary_wrap,
                                           bit lengthened);
    cp_direction: coverpoint backward {bins forward = {1'b0}; bins backward = {1'b1};}
    cp_wraps: coverpoint wraps {bins none = {0}; bins one = {1}; bins several = {[2:1000000]};}
    cp_secondary: coverpoint secondary_wrap {bins kept = {1'b0}; bins crossed = {1'b1};}
    cp_lengthened: coverpoint lengthened {bins kept = {1'b0}; bins lengthened = {1'b1};}
    cx_wraps: cross cp_direction, cp_wraps, cp_lengthened;
    cx_secondary: cross cp_direction, cp_secondary, cp_lengthened;
  endgroup

  cg_slew slew_cover = new();

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int unsigned random_mask();
    return $urandom_range(1, 16383);
  endfunction

  // Slew of a case, in 1/256 chip
  function automatic int case_slew(input string name, input int length, input int periods,
                                   input int min_epoch);
    int epoch_chips, fraction, value;
    epoch_chips = length * periods;
    fraction = ($urandom_range(0, 1) == 0) ? 0 : random_range(1, 255);
    case (name)
      // Across the primary wrap in either direction, often past the
      // secondary wrap as well
      "wrap": begin
        int wraps;
        wraps = ($urandom_range(0, 3) == 0) ? random_range(1, 130) : random_range(1, 3);
        if ($urandom_range(0, 1) == 0) wraps = -wraps;
        if ($urandom_range(0, 3) == 0) value = 256 * random_range(-16, -1) + fraction;
        else value = 256 * (wraps * length + random_range(-3, 2)) + fraction;
      end
      // Remaining length just below, at or just above the minimum
      "min_epoch": begin
        int grid;
        grid  = epoch_chips - min_epoch + random_range(-1, 1);
        value = 256 * (random_range(-2, 2) * epoch_chips + grid) + fraction;
      end
      // Whole epochs, which keep the epoch ends on block ends
      "block_end": begin
        value = ($urandom_range(0, 3) == 0) ? random_range(-512, 512) :
            256 * epoch_chips * random_range(-3, 3);
      end
      default: begin
        value = ($urandom_range(0, 1) == 0) ? random_range(-512, 512) :
            256 * length * random_range(-3, 3) + random_range(-300, 300);
        if (fast_code) value = (value & ~255) | random_range(160, 255);
      end
    endcase
    return value;
  endfunction

  function automatic void configure(input int ch, input int band, input bit long_code,
                                    input bit memory_pilot, input bit memory_data,
                                    input longint base_block, input bit block_end);
    int length, periods, min_epoch, modulation, data_enable, pilot_ls, data_ls;
    longint n0;
    int e0, period, chip, secondary, shift;
    int unsigned code_rate, max_rate, fraction;
    int taps[4];

    min_epoch = (band == BAND_G1) ? 256 : 512;
    max_rate  = (band == BAND_G1) ? 32'h4000_0000 : 32'h8000_0000;
    if (block_end) begin
      // 512 chips at 0.5 chip a sample: every epoch ends on a block end
      length  = 512;
      periods = 1;
    end else if (long_code) begin
      length  = random_range(1023, 4092);
      periods = 1;
    end else begin
      case ($urandom_range(
          0, 3
      ))
        0: length = random_range(3, 15);
        1: length = random_range(16, 100);
        2: length = random_range(100, 600);
        default: length = random_range(512, 1100);
      endcase
      periods = (min_epoch + length - 1) / length + random_range(0, 2);
      if (periods > 255) periods = 255;
      if (periods * length < min_epoch) periods = (min_epoch + length - 1) / length;
    end
    if (slew_case == "min_epoch" && !block_end) begin
      // Epochs of the minimum length or just above it
      if ($urandom_range(0, 1) == 0) length = min_epoch >> random_range(0, 5);
      else length = random_range(3, 600);
      periods = (min_epoch + length - 1) / length;
    end
    modulation = random_range(0, 2);
    data_enable = random_range(0, 3) != 0;
    pilot_ls = ($urandom_range(0, 2) == 0) ? 1 : random_range(2, 128);
    data_ls = ($urandom_range(0, 2) == 0) ? 1 : random_range(2, 128);
    if (slew_case == "wrap") begin
      pilot_ls = random_range(2, 128);
      data_ls  = random_range(2, 128);
    end

    cfg[ch] = '0;
    cfg[ch].band = BAND_W'(band);
    cfg[ch].data_enable = data_enable[0];
    cfg[ch].modulation = modulation_e'(modulation);
    // Channel 1 always runs with DUMP_ENABLE clear
    cfg[ch].dump_enable = ($urandom_range(0, 9) != 0) && (ch != 1);
    cfg[ch].length = CODE_LENGTH_W'(length);
    cfg[ch].periods = 8'(periods);
    cfg[ch].pilot.memory = memory_pilot;
    cfg[ch].pilot.lfsr1 = '{
        feedback: random_mask(),
        output_mask: random_mask(),
        init: random_mask()
    };
    cfg[ch].pilot.lfsr2 = '{
        feedback: random_mask(),
        output_mask: random_mask(),
        init: random_mask()
    };
    cfg[ch].pilot.base = CODEMEM_BIT_ADDR_W'($urandom());
    cfg[ch].pilot.secondary_length = 8'(pilot_ls);
    cfg[ch].pilot.secondary_word = CODEMEM_ADDR_W'($urandom());
    cfg[ch].data.memory = memory_data;
    cfg[ch].data.lfsr1 = '{
        feedback: random_mask(),
        output_mask: random_mask(),
        init: random_mask()
    };
    cfg[ch].data.lfsr2 = '{
        feedback: random_mask(),
        output_mask: random_mask(),
        init: random_mask()
    };
    cfg[ch].data.base = CODEMEM_BIT_ADDR_W'($urandom());
    cfg[ch].data.secondary_length = 8'(data_ls);
    cfg[ch].data.secondary_word = CODEMEM_ADDR_W'($urandom());

    cref_channel(ch, band, length, periods, modulation, int'(data_enable),
                 int'(cfg[ch].dump_enable));
    cref_component(
        ch, 0, int'(memory_pilot), cfg[ch].pilot.lfsr1.feedback, cfg[ch].pilot.lfsr1.output_mask,
        cfg[ch].pilot.lfsr1.init, cfg[ch].pilot.lfsr2.feedback, cfg[ch].pilot.lfsr2.output_mask,
        cfg[ch].pilot.lfsr2.init, cfg[ch].pilot.base, pilot_ls, cfg[ch].pilot.secondary_word);
    cref_component(
        ch, 1, int'(memory_data), cfg[ch].data.lfsr1.feedback, cfg[ch].data.lfsr1.output_mask,
        cfg[ch].data.lfsr1.init, cfg[ch].data.lfsr2.feedback, cfg[ch].data.lfsr2.output_mask,
        cfg[ch].data.lfsr2.init, cfg[ch].data.base, data_ls, cfg[ch].data.secondary_word);

    // Start anywhere in the first block or the next, on any lane
    n0 = (base_block + random_range(0, 1)) * BLOCK_SAMPLES + random_range(0, BLOCK_SAMPLES - 1);
    e0 = random_range(0, 1000);
    period = random_range(0, periods - 1);
    chip = random_range(0, length - 1);
    secondary = random_range(0, ((pilot_ls < data_ls) ? pilot_ls : data_ls) - 1);
    code_rate = fast_code ? max_rate : $urandom_range(max_rate / 2, max_rate);
    fraction = $urandom();
    if (block_end) begin
      n0        = (base_block + random_range(0, 1)) * BLOCK_SAMPLES;
      period    = 0;
      chip      = 0;
      code_rate = max_rate;
      fraction  = $urandom_range(0, 32'h7FFF_FFFF);
      if ((whole_start && $urandom_range(0, 1) == 0) || mode == "block_cost") fraction = 0;
    end
    if (slew_case == "start" && $urandom_range(0, 2) == 0) fraction = 0;
    for (int tap = 0; tap < 4; tap++) taps[tap] = random_range(-2048, 2048);
    start_lanes[n0%8]++;
    cref_start(ch, n0, e0, period, chip, secondary, fraction, $urandom(), int'($urandom()),
               code_rate, int'($urandom()) >>> 4, taps[0], taps[1], taps[2], taps[3]);

    // Commands on the epochs ahead, the start epoch included
    for (int epoch = e0; epoch < e0 + 24; epoch++) begin
      if ($urandom_range(0, 4) == 0) begin
        cref_command(ch, epoch, CMD_CODE_RATE,
                     (block_end || fast_code) ? longint'(max_rate) : longint'($urandom_range(
                     max_rate / 2, max_rate)));
      end
      if ($urandom_range(0, 4) == 0) begin
        cref_command(ch, epoch, CMD_CARRIER_RATE, longint'(int'($urandom()) >>> 3));
      end
      if ($urandom_range(0, 5) == 0) begin
        longint value;
        value = 0;
        for (int tap = 0; tap < 4; tap++)
        value |= longint'(16'(random_range(-2048, 2048))) << (16 * tap);
        cref_command(ch, epoch, CMD_TAPS, value);
      end
      if (slew_case != "") begin
        if ((slew_case == "start" && epoch == e0) || $urandom_range(0, 1) == 0) begin
          cref_command(ch, epoch, CMD_SLEW, longint'(case_slew(slew_case, length, periods, min_epoch
                       )));
          if (slew_case == "stop" && $urandom_range(0, 3) == 0) begin
            cref_command(ch, epoch + random_range(0, 1), CMD_STOP, 0);
          end
        end
      end else if (mode == "block_run" && epoch > e0 && $urandom_range(0, 5) == 0) begin
        // Whole epochs keep every epoch end on a block end
        int epochs;
        epochs = random_range(1, 3);
        if ($urandom_range(0, 1) == 0) epochs = -epochs;
        cref_command(ch, epoch, CMD_SLEW, longint'(256 * length * periods * epochs));
      end else if (!block_end && $urandom_range(0, 3) == 0) begin
        int span, value;
        span = 2 * periods * length * 256;
        case ($urandom_range(
            0, 3
        ))
          0: value = random_range(-512, 512);
          1: value = -256 * random_range(1, length);
          2: value = random_range(-span, span);
          default: value = 256 * length * random_range(-3, 3) + random_range(-300, 300);
        endcase
        if (fast_code) value = (value & ~255) | random_range(160, 255);
        cref_command(ch, epoch, CMD_SLEW, longint'(value));
      end
    end
    if (mode == "block_run") begin
      if (!ch[0] || $urandom_range(0, 1) == 0)
        cref_command(ch, e0 + random_range(8, 30), CMD_STOP, 0);
    end else if (mode == "block_cost") begin
      // Epoch e0 + 4 lasts two blocks, the slew of e0 + 7 moves the ends to
      // the middle of a block and that of e0 + 12 moves them back. Both
      // slews lengthen their epochs. Channels 0 and 1 end mid-block on lane
      // 0 (offset 512), the others on lane 6 (offset 510).
      shift = (ch < 2) ? 0 : 1;
      cref_command(ch, e0 + 4, CMD_CODE_RATE, longint'(max_rate / 2));
      cref_command(ch, e0 + 5, CMD_CODE_RATE, longint'(max_rate));
      cref_command(ch, e0 + 7, CMD_SLEW, longint'(256 * (length / 2 + shift)));
      cref_command(ch, e0 + 12, CMD_SLEW, longint'(256 * (length / 2 - shift)));
    end else if ($urandom_range(0, 3) == 0 && ch != overrun_channel) begin
      cref_command(ch, e0 + random_range(0, 12), CMD_STOP, 0);
    end

    tic_sample[ch]  = n0 + random_range(0, 6 * BLOCK_SAMPLES);
    tic_pending[ch] = ($urandom_range(0, 1) == 0) && (slew_case != "tic") &&
        (ch != overrun_channel) && (mode != "block_cost");
    if (tic_edges) begin
      tic_sample[ch] = (n0 / BLOCK_SAMPLES + random_range(1, 3)) * BLOCK_SAMPLES +
          tic_edge_count % LANES_PER_WORD;
      if ((tic_edge_count / LANES_PER_WORD) % 2 == 1)
        tic_sample[ch] += (BLOCK_WORDS - 1) * LANES_PER_WORD;
      tic_pending[ch] = 1'b1;
      tic_edge_count++;
    end
    if (mode == "block_run") begin
      // On the last sample of the START block, which its START job holds
      // back, on channels 0 and 2, and of one of the next three blocks on
      // the others
      tic_sample[ch]  = (n0 / BLOCK_SAMPLES + (ch[0] ? random_range(2, 4) : 1)) * BLOCK_SAMPLES - 1;
      tic_pending[ch] = 1'b1;
    end
    if (tic_pending[ch]) cref_tic(ch, tic_sample[ch]);

    next_block[ch]  = n0 / BLOCK_SAMPLES;
    start_block[ch] = next_block[ch];
    case (mode)
      "block_run": last_block[ch] = next_block[ch] + random_range(32, 48);
      "block_cost": last_block[ch] = next_block[ch] + 24;
      default: last_block[ch] = next_block[ch] + random_range(4, 10);
    endcase
    first_job[ch]   = 1'b1;
    finished[ch]    = 1'b0;
    held[ch]        = 1'b0;
    overrun_job[ch] = 1'b0;
  endfunction

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  function automatic bit all_done();
    for (int ch = 0; ch < channel_count; ch++) begin
      if (!finished[ch] || held[ch] || ((restarts_left[ch] > 0) && (ch != overrun_channel)))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic chan_state_t to_state(input int unsigned words[STATE_WORDS]);
    chan_state_t state;
    state = '0;
    state.next_sample = {words[1], words[0]};
    state.started = 1'b1;
    state.epoch = words[2];
    state.period = PERIOD_W'(words[3]);
    state.lengthened = words[4][0];
    state.chip = CODE_LENGTH_W'(words[5]);
    state.fraction = words[6];
    state.pilot = '{
        lfsr1: 14'(words[7]),
        lfsr2: 14'(words[8]),
        secondary: SECONDARY_W'(words[9])
    };
    state.data = '{
        lfsr1: 14'(words[10]),
        lfsr2: 14'(words[11]),
        secondary: SECONDARY_W'(words[12])
    };
    state.carrier_phase = words[13];
    state.carrier_cycles = words[14];
    state.code_rate = words[15];
    state.carrier_rate = words[16];
    for (int tap = 0; tap < 4; tap++) state.tap_offsets[tap] = 16'(words[17+tap]);
    for (int tap = 0; tap < TAPS; tap++) begin
      state.accumulators[tap][0] = words[21+2*tap];
      state.accumulators[tap][1] = words[22+2*tap];
    end
    state.sample_count = SAMPLE_COUNT_W'(words[33]);
    state.flags        = 8'(words[34]);
    return state;
  endfunction

  function automatic chan_update_t to_update(input int valid, input int epoch,
                                             input int unsigned words[UPDATE_WORDS]);
    chan_update_t update;
    update                    = '0;
    update.valid              = (valid != 0);
    update.epoch              = epoch;
    update.code_rate_valid    = words[0][0];
    update.code_rate          = words[1];
    update.carrier_rate_valid = words[2][0];
    update.carrier_rate       = words[3];
    update.taps_valid         = words[4][0];
    update.tap_offsets        = {words[6], words[5]};
    update.slew_valid         = words[7][0];
    update.slew_value         = words[8];
    update.stop               = words[9][0];
    update.slew_fraction      = 8'(words[10]);
    update.slew_chip          = CODE_LENGTH_W'(words[11]);
    update.slew_period        = PERIOD_W'(words[12]);
    update.slew_lengthened    = words[13][0];
    update.slew_pilot         = '{14'(words[14]), 14'(words[15]), SECONDARY_W'(words[16])};
    update.slew_data          = '{14'(words[17]), 14'(words[18]), SECONDARY_W'(words[19])};
    return update;
  endfunction

  int pick = 0;
  int dispatch_gap = 0;

  // Kinds of block for the block cost
  localparam int BLOCK_PLAIN = 0;
  localparam int BLOCK_MIDDLE = 1;
  localparam int BLOCK_LAST = 2;
  localparam int BLOCK_KINDS = 3;

  bit offered_end;
  bit offered_slew;
  bit offered_other;
  longint offered_key;
  int offered_kind;
  bit offered_excluded;
  bit offered_slewed;

  initial begin
    dispatch.valid = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (dispatch.valid && dispatch.ready) begin
        dispatch.valid <= 1'b0;
      end else if (!dispatch.valid && (dispatch_gap == 0)) begin
        // Lowest block a channel still needs. A channel that re-reads its
        // blocks falls behind the round robin, and the others wait for it
        // rather than let the writer overwrite its block.
        longint lowest;
        lowest = -1;
        for (int ch = 0; ch < channel_count; ch++) begin
          if (!finished[ch] && ch != overrun_channel) begin
            int unsigned state_words[STATE_WORDS];
            longint needed;
            cref_state(ch, state_words);
            needed = longint'(to_state(state_words).next_sample) / BLOCK_SAMPLES - (held[ch] ? 1 : 0);
            if (lowest < 0 || needed < lowest) lowest = needed;
          end
        end

        for (int step = 0; step < channel_count; step++) begin
          int ch;
          ch = (pick + step) % channel_count;
          if (finished[ch] && !held[ch] && (restarts_left[ch] > 0) && (ch != overrun_channel)) begin
            restarts_left[ch]--;
            configure(
                ch, int'(cfg[ch].band), split_memory, cfg[ch].pilot.memory, cfg[ch].data.memory,
                (ring_writing[cfg[ch].band] < 1) ? 1 : ring_writing[cfg[ch].band], aligned_mode());
          end
          if (!finished[ch] && !held[ch]) begin
            int unsigned state_words [ STATE_WORDS];
            int unsigned update_words[UPDATE_WORDS];
            chan_state_t state;
            int update_valid, update_epoch, flags;
            longint block;

            cref_state(ch, state_words);
            state        = to_state(state_words);
            block        = longint'(state.next_sample) / BLOCK_SAMPLES;
            if (lowest >= 0 && block > lowest + RING_SLOTS - 3 && ch != overrun_channel) continue;
            update_epoch = first_job[ch] ? int'(state.epoch) : int'(state.epoch) + 1;
            update_valid = cref_update(ch, update_epoch, update_words);

            // TIC on the slew sample or next to it
            if (slew_case == "tic" && !tic_pending[ch]) begin
              longint slewed, tic;
              slewed = cref_slew_sample(ch, (block + 1) * BLOCK_SAMPLES);
              if (slewed >= 0) begin
                tic = slewed + random_range(-1, 1);
                if (tic < longint'(state.next_sample)) tic = slewed;
                if (tic >= (block + 1) * BLOCK_SAMPLES) tic = slewed;
                cref_tic(ch, tic);
                tic_sample[ch]  = tic;
                tic_pending[ch] = 1'b1;
                tic_slews++;
                if (tic == slewed) tic_on_slew++;
                if (tic == slewed && slewed % 8 == 0) tic_on_slew_lane0++;
              end
            end

            ring_write_to(cfg[ch].band, block);
            if (ch == overrun_channel && block == overrun_block) begin
              overrun_job[ch] = 1'b1;
              overrun_context = state;
              overrun_dumped  = 1'b0;
              if (mode == "overwrite") begin
                // Block k is the oldest intact block (B - 6), and the writer
                // reaches its slot with block k + 8 while the engine reads it
                ring_write_to(cfg[ch].band, block + RING_SLOTS - 2);
                overwrite_armed = 1'b1;
              end else begin
                // The writer has started block k + 8 in the slot of this block
                ring_write_to(cfg[ch].band, block + RING_SLOTS);
              end
            end

            dispatch.valid        <= 1'b1;
            dispatch.channel      <= CHANNEL_W'(ch);
            dispatch.block        <= BLOCK_INDEX_W'(block);
            dispatch.start        <= first_job[ch];
            dispatch.start_sample <= state.next_sample;
            dispatch.cfg          <= cfg[ch];
            dispatch.state        <= state;
            dispatch.update       <= to_update(update_valid, update_epoch, update_words);
            dispatch.tic_sample   <= tic_sample[ch];
            dispatch.tic_valid    <= tic_pending[ch];

            void'(cref_run(ch, (block + 1) * BLOCK_SAMPLES));
            flags = cref_flags(ch);
            cref_state(ch, expected_state[ch]);
            expected_flags[ch] = flags;
            if (flags[3]) begin
              tic_pending[ch] = 1'b0;
              tic_lanes[tic_sample[ch]%8]++;
              if (tic_sample[ch] % BLOCK_SAMPLES == BLOCK_SAMPLES - 1) begin
                if (block == start_block[ch]) tic_held_samples++;
                else tic_last_samples++;
              end
            end
            slew_seen[ch] = 1'b0;
            if (flags[1] && update_valid != 0 && update_words[7] != 0) begin
              int whole, quotient, secondary;
              cref_last_slew(ch, quotient, secondary);
              slew_seen[ch] = 1'b1;
              slew_backward[ch] = int'(update_words[8]) < 0;
              slew_wraps[ch] = (quotient < 0) ? -quotient : quotient;
              slew_secondary_wrap[ch] = (secondary + quotient < 0) ||
                  (secondary + quotient >= int'(cfg[ch].pilot.secondary_length));
              slew_lengthened[ch] = update_words[13] != 0;
              whole = int'(update_words[8]) >>> 8;
              slews++;
              if (whole < 0) slews_back++;
              if (whole >= int'(cfg[ch].length)) slews_wrap_forward++;
              if (whole < 0 && update_words[11] != 0) slews_wrap_back++;
              if (update_words[13] != 0) slews_lengthened++;
              if (first_job[ch]) start_slews++;
              if (int'(cfg[ch].length) * int'(cfg[ch].periods) < ((cfg[ch].band == BAND_G1) ? 256 : 512) + int'(cfg[ch].length))
                slews_min_epoch++;
            end
            if (flags[2] && update_valid != 0 && update_words[7] != 0 && update_words[9] != 0)
              stop_slews++;
            if (flags[1] && update_valid != 0 && (update_words[0] != 0 || update_words[2] != 0))
              rate_boundaries++;

            // Epoch ends on the last sample of the block, and START jobs that
            // leave that sample to the next job
            if (flags[0] && (expected_state[ch][0] % BLOCK_SAMPLES == 0) && (expected_state[ch][33] == 0))
            begin
              block_end_epochs++;
              if (flags[2]) block_end_stops++;
            end
            if (first_job[ch] && !flags[2] && (expected_state[ch][0] % BLOCK_SAMPLES != 0))
              held_starts++;

            // After the START block every job of a block-aligned run closes
            // its epoch on the block's last sample with the next epoch's update
            if (mode == "block_run" && block > start_block[ch]) begin
              late_block_jobs++;
              if (flags[0] && (expected_state[ch][0] % BLOCK_SAMPLES == 0) &&
                  (expected_state[ch][33] == 0)) begin
                late_block_ends++;
              end else begin
                fail($sformatf(
                     "channel %0d block %0d: the reference ends no epoch on its last sample",
                     ch,
                     block
                     ));
              end
              if (flags[2]) late_block_stops++;
              if (flags[1] && update_valid != 0) begin
                if (update_words[7] != 0) late_block_slews++;
                if (update_words[0] != 0 || update_words[2] != 0) late_block_rates++;
                if (update_words[4] != 0) late_block_taps++;
              end
            end

            // Class of the job for the block cost
            offered_key <= longint'(ch) * (longint'(1) << 40) + block;
            offered_kind <= !flags[0] ? BLOCK_PLAIN :
                ((expected_state[ch][0] % BLOCK_SAMPLES == 0) && (expected_state[ch][33] == 0)) ?
                BLOCK_LAST : BLOCK_MIDDLE;
            offered_excluded <= first_job[ch] || (block == start_block[ch]) || flags[2] || flags[3];
            offered_slewed <= flags[1] && update_valid != 0 && update_words[7] != 0;

            offered_end <= flags[0] != 0;
            offered_slew  <= flags[0] != 0 && !first_job[ch] && update_valid != 0 &&
                update_words[7] != 0 && update_words[9] == 0;
            offered_other <= flags[2] != 0 || flags[3] != 0;
            if (flags[0]) begin
              boundary_lanes[(expected_state[ch][0]-expected_state[ch][33])%8]++;
            end
            if (debug) begin
              $display(
                  "%0d: dispatch ch %0d block %0d start %0d n %0d epoch %0d m %0d j %0d L %0d M %0d len %0d upd %0d(e %0d stop %0d slew %0d) flags %b exp next %0d",
                  cycle, ch, block, first_job[ch], state.next_sample, state.epoch, state.period,
                  state.chip, cfg[ch].length, cfg[ch].periods, state.lengthened, update_valid,
                  update_epoch, update_words[9], update_words[7], flags[3:0], {
                  expected_state[ch][1], expected_state[ch][0]});
            end
            first_job[ch]  = 1'b0;
            held[ch]       = 1'b1;
            if (flags[2] || block >= last_block[ch] || overrun_job[ch]) finished[ch] = 1'b1;
            jobs_sent++;
            pick = (ch + 1) % channel_count;
            break;
          end
        end
      end
      if (dispatch_gap > 0) dispatch_gap <= dispatch_gap - 1;
      else if (mode != "throughput" && $urandom_range(0, 9) == 0)
        dispatch_gap <= random_range(1, 40);
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  logic dumps_ready_q;
  logic writeback_ready_q;

  assign dumps.ready     = dumps_ready_q;
  assign writeback.ready = writeback_ready_q;

  always @(posedge clk) begin
    dumps_ready_q     <= ($urandom_range(0, 99) >= stall_percent);
    writeback_ready_q <= ($urandom_range(0, 99) >= stall_percent);
  end

  always @(posedge clk) begin
    if (rst_n && dumps.valid && dumps.ready) begin
      int unsigned words[RECORD_WORDS];
      logic [RECORD_BEATS*BEAT_W-1:0] expected;
      int ch;
      ch = int'(dumps.data[12:6]);
      records_seen++;
      if (dumps.data[3:0] == REC_DUMP && dumps.data[16+FLAG_RING_OFF]) ring_off_dumps++;
      if (ch >= channel_count) begin
        fail($sformatf("record for channel %0d, which does not exist", ch));
      end else if (cref_pop(ch, words) == 0) begin
        fail($sformatf("unexpected record kind %0d for channel %0d", dumps.data[3:0], ch));
      end else begin
        // An epoch that ended before the overwrite of its block can still be
        // dumped, and then only with the samples read before it
        for (int word = 0; word < RECORD_WORDS; word++) expected[32*word+:32] = words[word];
        if (overrun_job[ch] && dumps.data[3:0] == REC_DUMP) begin
          overrun_dumped     = 1'b1;
          overrun_dump_epoch = dumps.data[63:32];
          overrun_dump_last  = longint'(dumps.data[127:88]);
        end
        if (dumps.data !== expected && overrun_job[ch]) begin
          fail($sformatf("record of channel %0d from overwritten samples of its block", ch));
        end else if (dumps.data !== expected) begin
          fail($sformatf(
               "record mismatch, channel %0d kind %0d\n  got      %h\n  expected %h",
               ch,
               dumps.data[3:0],
               dumps.data,
               expected
               ));
        end
      end
    end
  end

  // ==========================================================================
  // Write-back
  // ==========================================================================

  function automatic void check_field(input int ch, input string name, input longint got,
                                      input longint expected);
    if (got != expected) begin
      fail($sformatf("channel %0d write-back %s: got %0h expected %0h", ch, name, got, expected));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && writeback.valid && writeback.ready) begin
      int ch;
      chan_state_t got;
      chan_state_t want;
      ch  = int'(writeback.channel);
      got = writeback.state;
      if (ch >= channel_count || !held[ch]) begin
        fail($sformatf("write-back for channel %0d that is not held", ch));
      end else if (overrun_job[ch]) begin
        check_field(ch, "overrun", writeback.overrun, 1);
        overrun_writebacks++;

        // Position after the last dumped epoch, with the samples of the
        // epoch in progress correlated before it
        if (overrun_dumped) begin
          overrun_kept_dumps++;
          check_field(ch, "overrun next_sample", got.next_sample, overrun_dump_last + 1);
          check_field(ch, "overrun epoch", got.epoch, overrun_dump_epoch + 1);
          check_field(ch, "overrun sample_count", got.sample_count, 0);
        end else begin
          check_field(ch, "overrun next_sample", got.next_sample, overrun_context.next_sample);
          check_field(ch, "overrun epoch", got.epoch, overrun_context.epoch);
          check_field(ch, "overrun sample_count", got.sample_count, overrun_context.sample_count);
        end
        held[ch] = 1'b0;
        jobs_done++;
        // The block was overwritten, so its expected records are void
        begin
          int unsigned words[RECORD_WORDS];
          while (cref_pop(ch, words) != 0);
        end
      end else begin
        want = to_state(expected_state[ch]);
        check_field(ch, "boundary", writeback.boundary, expected_flags[ch] & 1);
        check_field(ch, "update_used", writeback.update_used, (expected_flags[ch] >> 1) & 1);
        check_field(ch, "stopped", writeback.stopped, (expected_flags[ch] >> 2) & 1);
        check_field(ch, "tic_latched", writeback.tic_latched, (expected_flags[ch] >> 3) & 1);
        check_field(ch, "overrun", writeback.overrun, 0);
        check_field(ch, "next_sample", got.next_sample, want.next_sample);
        check_field(ch, "epoch", got.epoch, want.epoch);
        check_field(ch, "period", got.period, want.period);
        check_field(ch, "lengthened", got.lengthened, want.lengthened);
        check_field(ch, "chip", got.chip, want.chip);
        check_field(ch, "fraction", got.fraction, want.fraction);
        if (!cfg[ch].pilot.memory) begin
          check_field(ch, "pilot lfsr1", got.pilot.lfsr1, want.pilot.lfsr1);
          check_field(ch, "pilot lfsr2", got.pilot.lfsr2, want.pilot.lfsr2);
        end
        check_field(ch, "pilot secondary", got.pilot.secondary, want.pilot.secondary);
        if (!cfg[ch].data.memory || !cfg[ch].data_enable) begin
          check_field(ch, "data lfsr1", got.data.lfsr1, want.data.lfsr1);
          check_field(ch, "data lfsr2", got.data.lfsr2, want.data.lfsr2);
        end
        check_field(ch, "data secondary", got.data.secondary, want.data.secondary);
        check_field(ch, "carrier phase", got.carrier_phase, want.carrier_phase);
        check_field(ch, "carrier cycles", got.carrier_cycles, want.carrier_cycles);
        check_field(ch, "code rate", got.code_rate, want.code_rate);
        check_field(ch, "carrier rate", got.carrier_rate, want.carrier_rate);
        check_field(ch, "tap offsets", got.tap_offsets, want.tap_offsets);
        check_field(ch, "sample count", got.sample_count, want.sample_count);
        check_field(ch, "flags", got.flags, want.flags);
        for (int tap = 0; tap < TAPS; tap++) begin
          check_field(ch, $sformatf("accumulator %0d I", tap), got.accumulators[tap][0],
                      want.accumulators[tap][0]);
          check_field(ch, $sformatf("accumulator %0d Q", tap), got.accumulators[tap][1],
                      want.accumulators[tap][1]);
        end
        if (slew_seen[ch] && writeback.update_used) begin
          slew_cover.sample(slew_backward[ch], slew_wraps[ch], slew_secondary_wrap[ch],
                            slew_lengthened[ch]);
        end
        held[ch] = 1'b0;
        jobs_done++;
      end
    end
  end

  // ==========================================================================
  // Ring overwrite during a block read
  // ==========================================================================

  // The writer starts block k + 8 after the engine has taken overwrite_word
  // words of block k, so only the end-of-block slot check can find it
  bit overwrite_armed = 1'b0;
  int overwrite_word = 0;
  int overwrite_reads = 0;
  int overwrites = 0;
  int overrun_writebacks = 0;

  always @(posedge clk) begin
    if (overwrite_armed && ring.req_valid && ring.req_ready && ring.req_band == BAND_L5 &&
        int'(ring.req_word) / BLOCK_WORDS == int'(overrun_block % RING_SLOTS)) begin
      if (overwrite_reads == overwrite_word) begin
        ring_write_to(BAND_L5, overrun_block + RING_SLOTS);
        overwrite_armed = 1'b0;
        overwrites++;
      end
      overwrite_reads++;
    end
  end

  // ==========================================================================
  // Timebase restart and core reset in mid-traffic
  // ==========================================================================

  // The engine drops the jobs in hand without records, so the testbench
  // forgets them too, and the channels start again on the new timebase.
  function automatic void drop_all();
    int unsigned words[RECORD_WORDS];
    for (int ch = 0; ch < channel_count; ch++) begin
      if (held[ch]) dropped_jobs++;
      held[ch] = 1'b0;
      while (cref_pop(ch, words) != 0);
      finished[ch] = 1'b1;
      if (restarts_left[ch] < 1) restarts_left[ch] = 1;
    end
    jobs_done = jobs_sent;
  endfunction

  // A mode without a restart or reset leaves its cycle at -1, which must not
  // match cycle 0 and drop the first jobs
  always @(posedge clk) begin
    timebase.restart <= (restart_cycle >= 0) && (cycle == restart_cycle);
    if (((restart_cycle >= 0) && (cycle == restart_cycle + 1)) ||
        ((reset_cycle >= 0) && (cycle == reset_cycle + 1))) begin
      drop_all();
      dispatch.valid <= 1'b0;
    end
    if ((reset_cycle >= 0) && (cycle == reset_cycle)) rst_n <= 1'b0;
    if ((reset_cycle >= 0) && (cycle == reset_cycle + 4)) rst_n <= 1'b1;
  end

  // ==========================================================================
  // Throughput
  // ==========================================================================

  // Switch cycles: from the last group of one job to the first group of the
  // next. A switch counts as steady when the next job is not a start and was
  // taken at least 100 cycles earlier, so its preparation was hidden.
  longint last_group_cycle = -1;
  int     last_group_slot = -1;
  longint first_group_cycle     [2];
  longint job_passes            [2];
  longint accept_cycle          [2];
  bit     accept_start          [2];
  longint lane_passes = 0;
  longint words_taken = 0;
  longint run_cycles = 0;
  longint busy_cycles = 0;
  int     switches = 0;
  longint switch_total = 0;
  int     switch_max = 0;
  int     steady_switches = 0;
  longint steady_total = 0;
  int     steady_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (busy) busy_cycles++;
      if (dut.word_valid && dut.word_ready) words_taken++;
      if (dispatch.valid && dispatch.ready) begin
        accept_cycle[dut.take_slot_q] = cycle;
        accept_start[dut.take_slot_q] = dispatch.start;
      end
      if (dut.issue_valid && (dut.issue.op == kg_corr_pkg::OP_LANES)) begin
        int slot;
        slot = int'(dut.issue.slot);
        lane_passes++;
        if (slot != last_group_slot) begin
          if (last_group_slot >= 0) begin
            int gap;
            gap = int'(cycle - last_group_cycle) - 1;
            run_cycles += last_group_cycle - first_group_cycle[last_group_slot] + 1;
            switches++;
            switch_total += gap;
            if (gap > switch_max) switch_max = gap;
            if (!accept_start[slot] && (cycle - accept_cycle[slot] > 100)) begin
              steady_switches++;
              steady_total += gap;
              if (gap > steady_max) steady_max = gap;
            end
          end
          first_group_cycle[slot] = cycle;
        end
        last_group_cycle = cycle;
        last_group_slot  = slot;
      end
    end
  end

  // ==========================================================================
  // Epoch split cost
  // ==========================================================================

  // Cycles from the first to the last lane pass of a job, less the groups
  // it covers. A job without an epoch end, TIC or stop must spend none, so
  // the extra cycles of a job with one epoch end are the cost of its split.
  bit     job_end_kind          [2];
  bit     job_slew_kind         [2];
  bit     job_other_kind        [2];
  bit     job_lanes_seen        [2];
  longint job_first_lanes_cycle [2];
  longint job_last_lanes_cycle  [2];
  int     job_groups            [2];
  int     plain_jobs = 0;
  int     plain_extra_max = 0;
  int     split_jobs = 0;
  int     split_extra_total = 0;
  int     split_extra_max = 0;
  int     slew_jobs = 0;
  int     slew_extra_total = 0;
  int     slew_extra_max = 0;

  always @(posedge clk) begin
    if (rst_n && !timebase.restart) begin
      if (dispatch.valid && dispatch.ready) begin
        job_end_kind[dut.take_slot_q]   = offered_end;
        job_slew_kind[dut.take_slot_q]  = offered_slew;
        job_other_kind[dut.take_slot_q] = offered_other;
        job_lanes_seen[dut.take_slot_q] = 1'b0;
      end
      if (dut.issue_valid) begin
        int slot;
        slot = int'(dut.issue.slot);
        if (dut.issue.op == kg_corr_pkg::OP_LANES) begin
          if (!job_lanes_seen[slot]) begin
            job_lanes_seen[slot]        = 1'b1;
            job_first_lanes_cycle[slot] = cycle;
            job_groups[slot]            = 1;
          end else if (dut.issue.first_lane == 0) begin
            job_groups[slot]++;
          end
          job_last_lanes_cycle[slot] = cycle;
        end else if (dut.issue.op == kg_corr_pkg::OP_END && job_lanes_seen[slot] &&
                     !job_other_kind[slot]) begin
          int extra;
          extra = int'(job_last_lanes_cycle[slot] - job_first_lanes_cycle[slot]) + 1 -
              job_groups[slot];
          if (!job_end_kind[slot]) begin
            plain_jobs++;
            if (extra > plain_extra_max) plain_extra_max = extra;
          end else if (job_slew_kind[slot]) begin
            slew_jobs++;
            slew_extra_total += extra;
            if (extra > slew_extra_max) slew_extra_max = extra;
          end else begin
            split_jobs++;
            split_extra_total += extra;
            if (extra > split_extra_max) split_extra_max = extra;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Block cost
  // ==========================================================================

  // Sequencer cycles from the take of each job to its end pass, summed over
  // the jobs that read one block of one channel. A block whose epoch ends
  // on its last sample is compared with the same channel's blocks without an
  // epoch end and with one in the middle.
  longint cost_key      [2];
  longint take_cycle    [2];
  int     block_cycles  [longint];
  int     block_jobs    [longint];
  int     block_kind    [longint];
  bit     block_excluded[longint];
  bit     block_slewed  [longint];

  always @(posedge clk) begin
    if (rst_n && !timebase.restart) begin
      if (dispatch.valid && dispatch.ready) begin
        cost_key[dut.take_slot_q] = offered_key;
        if (!block_jobs.exists(offered_key)) begin
          block_cycles[offered_key]   = 0;
          block_jobs[offered_key]     = 0;
          block_kind[offered_key]     = BLOCK_PLAIN;
          block_excluded[offered_key] = 1'b0;
          block_slewed[offered_key]   = 1'b0;
        end
        block_jobs[offered_key]++;
        if (offered_kind > block_kind[offered_key]) block_kind[offered_key] = offered_kind;
        block_excluded[offered_key] |= offered_excluded;
        block_slewed[offered_key] |= offered_slewed;
      end
      if (dut.sequencer.run_take) take_cycle[dut.sequencer.run_slot_q] = cycle;
      if (dut.sequencer.run_finish) begin
        block_cycles[cost_key[dut.sequencer.run_slot_q]] +=
            int'(cycle - take_cycle[dut.sequencer.run_slot_q]) + 1;
      end
    end
  end

  // Counts, extremes and totals by channel, slew and kind
  int cost_count [CHANNELS][2][BLOCK_KINDS];
  int cost_min   [CHANNELS][2][BLOCK_KINDS];
  int cost_max   [CHANNELS][2][BLOCK_KINDS];
  int cost_total [CHANNELS][2][BLOCK_KINDS];
  int shared_blocks = 0;

  function automatic void block_cost_report();
    string kind_name[BLOCK_KINDS] = '{"no epoch end", "end mid-block", "end on the last sample"};
    foreach (cost_count[ch, slewed, kind]) begin
      cost_count[ch][slewed][kind] = 0;
      cost_min[ch][slewed][kind]   = 0;
      cost_max[ch][slewed][kind]   = 0;
      cost_total[ch][slewed][kind] = 0;
    end
    foreach (block_jobs[key]) begin
      int ch, slewed, kind, cycles;
      ch = int'(key >> 40);
      if (block_jobs[key] > 1 && !block_excluded[key]) shared_blocks++;
      if (block_excluded[key]) continue;
      slewed = int'(block_slewed[key]);
      kind   = block_kind[key];
      cycles = block_cycles[key];
      if (cost_count[ch][slewed][kind] == 0 || cycles < cost_min[ch][slewed][kind])
        cost_min[ch][slewed][kind] = cycles;
      if (cycles > cost_max[ch][slewed][kind]) cost_max[ch][slewed][kind] = cycles;
      cost_count[ch][slewed][kind]++;
      cost_total[ch][slewed][kind] += cycles;
    end
    $display("tb_corr: %0d blocks after a START block read by more than one job", shared_blocks);
    if (shared_blocks != 0) fail("a block after the START block was read by more than one job");
    for (int ch = 0; ch < channel_count; ch++) begin
      for (int slewed = 0; slewed < 2; slewed++) begin
        for (int kind = 0; kind < BLOCK_KINDS; kind++) begin
          if (cost_count[ch][slewed][kind] == 0) continue;
          $display("tb_corr: channel %0d, %s%s: %0d blocks, %0d to %0d cycles, mean %0.2f", ch,
                   kind_name[kind], slewed ? " with slew" : "", cost_count[ch][slewed][kind],
                   cost_min[ch][slewed][kind], cost_max[ch][slewed][kind],
                   real'(cost_total[ch][slewed][kind]) / cost_count[ch][slewed][kind]);
        end
      end
    end
  endfunction

  // Extra cycles of the blocks of one kind over the channel's cheapest
  // block without an epoch end, and over its dearest block with one in the
  // middle
  function automatic void block_cost_check();
    for (int ch = 0; ch < channel_count; ch++) begin
      int plain, middle, last;
      if (cost_count[ch][0][BLOCK_PLAIN] < 2 || cost_count[ch][0][BLOCK_MIDDLE] < 3 ||
          cost_count[ch][0][BLOCK_LAST] < 10) begin
        fail($sformatf(
             "channel %0d: too few blocks measured (%0d, %0d, %0d)",
             ch,
             cost_count[ch][0][BLOCK_PLAIN],
             cost_count[ch][0][BLOCK_MIDDLE],
             cost_count[ch][0][BLOCK_LAST]
             ));
        continue;
      end
      plain  = cost_min[ch][0][BLOCK_PLAIN];
      middle = cost_max[ch][0][BLOCK_MIDDLE];
      last   = cost_max[ch][0][BLOCK_LAST];
      $display(
          "tb_corr: channel %0d extra cycles per epoch end: %0d mid-block, %0d on the last sample, %0d over mid-block",
          ch, middle - plain, last - plain, last - middle);
      if (middle - plain > 1)
        fail($sformatf("channel %0d: a mid-block epoch end cost %0d cycles", ch, middle - plain));
      if (last - plain > 1)
        fail($sformatf(
             "channel %0d: an epoch end on a block's last sample cost %0d cycles", ch, last - plain
             ));
      if (last - middle > 1)
        fail($sformatf(
             "channel %0d: an epoch end on a block's last sample cost %0d cycles more than one mid-block",
             ch,
             last - middle
             ));
      for (int kind = BLOCK_MIDDLE; kind < BLOCK_KINDS; kind++) begin
        if (cost_count[ch][1][kind] > 0 && cost_max[ch][1][kind] - plain > 1)
          fail($sformatf(
               "channel %0d: an epoch end with slew cost %0d cycles",
               ch,
               cost_max[ch][1][kind] - plain
               ));
      end
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    debug = $test$plusargs("debug");
    fast_code = $test$plusargs("fast_code");
    codemem_loads = $test$plusargs("codemem_loads");
    split_memory = $test$plusargs("split_memory");
    tic_edges = $test$plusargs("tic_edges");
    whole_start = $test$plusargs("whole_start");
    void'($value$plusargs("slew_case=%s", slew_case));
    void'($urandom(seed));
    cref_seed(seed);
    foreach (boundary_lanes[lane]) begin
      boundary_lanes[lane] = 0;
      start_lanes[lane] = 0;
      tic_lanes[lane] = 0;
    end
    for (int band = 0; band < BANDS; band++) begin
      ring_writing[band] = -1;
      for (int slot = 0; slot < RING_SLOTS; slot++) ring_block[band][slot] = -1;
    end

    channel_count = CHANNELS;
    foreach (restarts_left[ch])
    restarts_left[ch] = (mode == "throughput") ? 0 : ((mode == "split" || tic_edges) ? 8 :
        ((mode == "block_run") ? 1 : ((mode == "block_cost") ? 2 : 3)));
    case (mode)
      "throughput": begin
        stall_percent = 0;
        for (int ch = 0; ch < CHANNELS; ch++) configure(ch, BAND_L5, 1'b1, 1'b0, 1'b0, 1, 1'b0);
      end
      "memory": begin
        for (int ch = 0; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 2), ch[0], 1'b1, ch[1], 1, 1'b0);
      end
      // Channel 0 runs alone on L5 with no STOP or TIC, so it reaches its
      // overrun block
      "overrun", "overwrite": begin
        overrun_channel = 0;
        configure(0, BAND_L5, 1'b0, 1'b0, 1'b0, 1, 1'b0);
        for (int ch = 1; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 1), 1'b0, 1'b0, 1'b0, 1, 1'b0);
        overrun_block = next_block[0] + 3;
        overwrite_word = random_range(0, BLOCK_WORDS - 2);
      end
      "split": begin
        stall_percent = 0;
        for (int ch = 0; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 2), split_memory, split_memory, split_memory && ch[1], 1,
                  1'b0);
      end
      "block_end": begin
        for (int ch = 0; ch < CHANNELS; ch++) configure(ch, BAND_L5, 1'b0, 1'b0, 1'b0, 1, 1'b1);
      end
      // Channels 2 and 3 read their pilot code from the code memory
      "block_run": begin
        for (int ch = 0; ch < CHANNELS; ch++) configure(ch, BAND_L5, 1'b0, ch[1], ch == 3, 1, 1'b1);
      end
      "block_cost": begin
        stall_percent = 0;
        for (int ch = 0; ch < CHANNELS; ch++) configure(ch, BAND_L5, 1'b0, 1'b0, 1'b0, 1, 1'b1);
      end
      "restart": begin
        for (int ch = 0; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 2), 1'b0, ch == 3, 1'b0, 1, 1'b0);
        restart_cycle = 1500;
        reset_cycle   = 4000;
      end
      "memory_reset": begin
        for (int ch = 0; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 2), ch[0], 1'b1, ch[1], 1, 1'b0);
        restart_cycle = 1500;
        reset_cycle   = 3000 + random_range(0, 2000);
      end
      default: begin
        for (int ch = 0; ch < CHANNELS; ch++)
        configure(ch, random_range(0, 2), 1'b0, ch == 3, 1'b0, 1, 1'b0);
      end
    endcase

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Polled each clock because Verilator does not wake a wait on a function call
    while (!((jobs_done == jobs_sent) && (jobs_sent > 0) && all_done())) @(posedge clk);
    repeat (50) @(posedge clk);

    for (int ch = 0; ch < channel_count; ch++) begin
      int unsigned words[RECORD_WORDS];
      if (cref_pop(ch, words) != 0) fail($sformatf("channel %0d: expected record never came", ch));
    end

    $display(
        "tb_corr: lanes %0d mode %s seed %0d: %0d jobs (%0d dropped), %0d records, %0d slews, %0d rate boundaries",
        NUM_LANES, mode, seed, jobs_done, dropped_jobs, records_seen, slews, rate_boundaries);
    $display("tb_corr: %0d dumps of channels with DUMP_ENABLE clear", ring_off_dumps);
    if (mode == "random" && ring_off_dumps == 0)
      fail("no dump of a channel with DUMP_ENABLE clear");
    $display(
        "tb_corr: slews %0d: %0d backward, %0d over the primary wrap forward, %0d backward, %0d lengthened, %0d on a minimum-length epoch",
        slews, slews_back, slews_wrap_forward, slews_wrap_back, slews_lengthened, slews_min_epoch);
    $display(
        "tb_corr: slew case '%s': %0d start slews, %0d slews with a stop, %0d TICs at a slew (%0d on the slew sample, %0d of them on lane 0)",
        slew_case, start_slews, stop_slews, tic_slews, tic_on_slew, tic_on_slew_lane0);
    if (overrun_channel >= 0) begin
      $display("tb_corr: overrun block %0d, %0d overrun write-backs, %0d after a dump",
               overrun_block, overrun_writebacks, overrun_kept_dumps);
      if (mode == "overwrite") begin
        $display("tb_corr: %0d overwrites after %0d words of the block", overwrites,
                 overwrite_word);
      end
      if (overrun_writebacks == 0) fail("the overrun block was never written back");
      if (mode == "overwrite" && overwrites == 0) fail("the overrun block was never overwritten");
    end
    if (slew_case == "wrap" && (slews_wrap_forward == 0 || slews_wrap_back == 0))
      fail("no slew across the primary wrap in one direction");
    if (slew_case == "min_epoch" && (slews_min_epoch == 0 || slews_lengthened == 0))
      fail("no lengthened slew on a minimum-length epoch");
    if (slew_case == "start" && start_slews == 0) fail("no slew at a start sample");
    if (slew_case == "stop" && stop_slews == 0) fail("no stop on a slewed epoch");
    if (slew_case == "tic" && tic_slews == 0) fail("no TIC at a slew");
    if (slew_case == "block_end" && slews == 0) fail("no slew at a block end");
    $display(
        "tb_corr: %0d epoch ends on a block's last sample (%0d with a stop), %0d jobs held back one sample",
        block_end_epochs, block_end_stops, held_starts);
    if (aligned_mode() && block_end_epochs == 0)
      fail("no epoch end on a block's last sample in its own job");
    if (mode == "block_run") begin
      $display(
          "tb_corr: %0d jobs after a START block, %0d closing their epoch at the block end (%0d with a stop, %0d a slew, %0d a rate, %0d tap offsets)",
          late_block_jobs, late_block_ends, late_block_stops, late_block_slews, late_block_rates,
          late_block_taps);
      if (late_block_jobs < 100)
        fail($sformatf("only %0d jobs after a START block", late_block_jobs));
      if (late_block_stops == 0 || late_block_slews == 0 || late_block_rates == 0 ||
          late_block_taps == 0)
        fail("no stop, slew, rate or tap update at a block end");
      $display(
          "tb_corr: %0d TICs on a START job's held-back sample, %0d on a later block's last sample",
          tic_held_samples, tic_last_samples);
      if (tic_held_samples == 0 || tic_last_samples == 0)
        fail("no TIC on a held-back sample or on a later block's last sample");
    end
    if (mode == "block_run" || mode == "block_cost") block_cost_report();
    if (mode == "block_cost") block_cost_check();
    if (whole_start && held_starts == 0) fail("no job held back one sample");
    $display("tb_corr: epoch ends per lane %p, starts per lane %p, TIC per lane %p",
             boundary_lanes, start_lanes, tic_lanes);
    if (last_group_slot >= 0)
      run_cycles += last_group_cycle - first_group_cycle[last_group_slot] + 1;
    $display(
        "tb_corr: %0d words in %0d passes over %0d cycles of running jobs (%0.3f words a cycle), %0d busy cycles",
        words_taken, lane_passes, run_cycles,
        (run_cycles > 0) ? real'(words_taken) / run_cycles : 0.0, busy_cycles);
    $display(
        "tb_corr: job switches %0d, mean %0.2f, max %0d cycles; steady switches %0d, mean %0.2f, max %0d cycles",
        switches, (switches > 0) ? real'(switch_total) / switches : 0.0, switch_max,
        steady_switches, (steady_switches > 0) ? real'(steady_total) / steady_switches : 0.0,
        steady_max);
    $display(
        "tb_corr: epoch split cost: %0d ends without slew, mean %0.2f, max %0d cycles; %0d ends with slew, mean %0.2f, max %0d cycles; %0d jobs without an end, max %0d cycles",
        split_jobs, (split_jobs > 0) ? real'(split_extra_total) / split_jobs : 0.0,
        split_extra_max, slew_jobs, (slew_jobs > 0) ? real'(slew_extra_total) / slew_jobs : 0.0,
        slew_extra_max, plain_jobs, plain_extra_max);
    if (mode == "split") begin
      if (split_jobs < 20) fail($sformatf("only %0d epoch ends without slew measured", split_jobs));
      if (plain_extra_max != 0)
        fail($sformatf("a job without an epoch end spent %0d extra cycles", plain_extra_max));
      if (split_extra_max > 1)
        fail($sformatf("an epoch end without slew cost %0d cycles", split_extra_max));
      if ($test$plusargs("split_slew")) begin
        if (slew_jobs < 5) fail($sformatf("only %0d epoch ends with slew measured", slew_jobs));
        if (slew_extra_max > 1)
          fail($sformatf("an epoch end with slew cost %0d cycles", slew_extra_max));
      end
    end
    if (errors == 0) begin
      $display("PASS tb_corr");
    end else begin
      $display("FAIL tb_corr: %0d errors", errors);
      $fatal(1, "tb_corr failed");
    end
    $finish;
  end

endmodule
