// ============================================================================
// tb_loop.sv : loop engine testbench against the C loop reference
// ============================================================================

module tb_loop;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;

  parameter int NUM_CHANNELS = 128;

  localparam int WORDS = 16;
  localparam int OUT_WORDS = 12;
  localparam int MODEL_WORDS = 10;
  localparam int FLAG_BIT = 16 + FLAG_PHASE_LOCK;
  localparam real TWO_PI = 6.283185307179586;
  localparam int WINDOW_DUMPS_TB = 32;

  // Words of a bandwidth table entry
  localparam int WORD_K1 = 0;
  localparam int WORD_K2 = 1;
  localparam int WORD_K3 = 2;
  localparam int WORD_D1 = 5;
  localparam int WORD_D2 = 6;
  localparam int WORD_BANDS = 7;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void lref_reset();
  import "DPI-C" function void lref_config(
    input int ch,
    input int data_enable,
    input int bandwidth,
    input int very_early,
    input int very_late,
    input int start_code,
    input int start_carrier,
    input int aiding,
    input int tong,
    input int tong_threshold,
    input int bump
  );
  import "DPI-C" function void lref_table(
    input int entry,
    input int word,
    input int value
  );
  import "DPI-C" function int lref_status(input int ch);
  import "DPI-C" function void lref_record(
    input int words[WORDS],
    input int mode,
    output int out[OUT_WORDS]
  );

  // The C model of dv/model, which the directed filter tests check against.
  // Only those tests call it, so the other rows need not link it.
  import "DPI-C" function void lmod_reset();
  import "DPI-C" function void lmod_table(
    input int entry,
    input int word,
    input int value
  );
  import "DPI-C" function void lmod_config(
    input int ch,
    input int data_enable,
    input int bandwidth,
    input int very_early,
    input int very_late,
    input int start_code,
    input int start_carrier,
    input int aiding,
    input int tong,
    input int tong_threshold,
    input int bump,
    input int mode
  );
  import "DPI-C" function void lmod_record(
    input int words[WORDS],
    output int out[MODEL_WORDS]
  );
  import "DPI-C" function void lmod_saturations(
    output int a,
    output int v,
    output int c
  );

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #0.87 clk = !clk;

  kg_if_dump dumps ();
  kg_if_record #(.BEATS(RECORD_BEATS)) ring ();
  kg_if_loop_stage stage ();

  logic                                                            cfg_valid;
  logic         [        CHANNEL_W-1:0]                            cfg_channel;
  loop_cfg_t                                                       cfg;
  logic         [BANDWIDTH_ENTRIES-1:0][BANDWIDTH_WORDS-1:0][31:0] bandwidth_table = '0;
  logic         [        CHANNEL_W-1:0]                            status_channel = '0;
  loop_status_t                                                    status;

  kg_loop #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .dumps          (dumps.sink),
      .ring           (ring.source),
      .stage          (stage.loop),
      .cfg_valid      (cfg_valid),
      .cfg_channel    (cfg_channel),
      .cfg            (cfg),
      .bandwidth_table(bandwidth_table),
      .status_channel (status_channel),
      .status         (status)
  );

  // ==========================================================================
  // Settings
  // ==========================================================================

  string  test = "random";
  int     records_wanted = 3000;
  int     ring_ready_percent = 70;
  int     stage_ready_percent = 70;
  longint cycle_budget = 2_000_000;
  int     errors = 0;
  longint cycle = 0;

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("records=%d", records_wanted));
    void'($value$plusargs("ring_ready=%d", ring_ready_percent));
    void'($value$plusargs("stage_ready=%d", stage_ready_percent));
    void'($value$plusargs("cycles=%d", cycle_budget));
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle == cycle_budget) begin
      $fatal(1, "tb_loop: watchdog after %0d cycles", cycle_budget);
    end
  end

  // ==========================================================================
  // Expected outputs and monitors
  // ==========================================================================

  typedef struct {
    int           channel;
    chan_update_t update;
  } stage_write_t;

  logic         [RECORD_BEATS*BEAT_W-1:0] ring_expected       [$];
  stage_write_t                           stage_expected      [$];
  int                                     ring_seen = 0;
  int                                     stage_seen = 0;
  int                                     watch_channel = -1;
  logic         [                   31:0] watch_rate_max = '0;
  int                                     watch_rates = 0;
  int                                     watch_low = 0;
  int                                     accepted = 0;
  int                                     slews = 0;
  int                                     switches = 0;
  longint                                 first_accept = -1;
  longint                                 last_accept = 0;
  longint                                 accept_cycles       [$];

  // Rates the C model expects, for the channels of a directed filter test
  typedef struct {
    int          channel;
    logic [31:0] carrier_rate;
    logic [31:0] code_rate;
  } model_rates_t;

  bit           model_on = 1'b0;
  bit           model_watch       [NUM_CHANNELS];
  model_rates_t model_expected    [           $];
  int           model_checked = 0;
  int           model_out         [ MODEL_WORDS];

  always @(posedge clk) begin
    if (rst_n) begin
      ring.ready  <= ($urandom_range(99, 0) < ring_ready_percent);
      stage.ready <= ($urandom_range(99, 0) < stage_ready_percent);
    end else begin
      ring.ready  <= 1'b0;
      stage.ready <= 1'b0;
    end
  end

  // The ports are checked from the second cycle of a reset, after the first
  // reset edge has cleared the flops behind them.
  logic reset_before = 1'b0;

  always @(posedge clk) begin
    reset_before <= !rst_n;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_before && (dumps.ready || ring.valid || stage.valid)) begin
        $error("tb_loop: a port is active in reset");
        errors++;
      end
    end else begin
      if (ring.valid && ring.ready) begin
        ring_seen++;
        if (ring_expected.size() == 0) begin
          $error("tb_loop: unexpected record %h", ring.data[127:0]);
          errors++;
        end else if (ring.data !== ring_expected[0]) begin
          $error("tb_loop: record %0d differs\n  got      %h\n  expected %h", ring_seen, ring.data,
                 ring_expected[0]);
          errors++;
          void'(ring_expected.pop_front());
        end else begin
          void'(ring_expected.pop_front());
        end
      end
      if (stage.valid && stage.ready) begin
        stage_seen++;
        if (stage_expected.size() == 0) begin
          $error("tb_loop: unexpected stage write for channel %0d", stage.channel);
          errors++;
        end else begin
          if (int'(stage.channel) != stage_expected[0].channel ||
              stage.update !== stage_expected[0].update) begin
            $error("tb_loop: stage write %0d differs\n  got      ch %0d %p\n  expected ch %0d %p",
                   stage_seen, stage.channel, stage.update, stage_expected[0].channel,
                   stage_expected[0].update);
            errors++;
          end
          void'(stage_expected.pop_front());
        end
        if (model_on && model_watch[stage.channel] && stage.update.carrier_rate_valid) begin
          if (model_expected.size() == 0) begin
            $error("tb_loop: stage write for channel %0d without a model update", stage.channel);
            errors++;
          end else begin
            model_rates_t rates;
            rates = model_expected.pop_front();
            model_checked++;
            if (int'(stage.channel) != rates.channel || !stage.update.code_rate_valid ||
                stage.update.carrier_rate !== rates.carrier_rate ||
                stage.update.code_rate !== rates.code_rate) begin
              $error("tb_loop: channel %0d rates %h %h, the C model gives channel %0d %h %h",
                     stage.channel, stage.update.carrier_rate, stage.update.code_rate,
                     rates.channel, rates.carrier_rate, rates.code_rate);
              errors++;
            end
          end
        end
        if (int'(stage.channel) == watch_channel && stage.update.code_rate_valid) begin
          watch_rates++;
          if (stage.update.code_rate != watch_rate_max) watch_low++;
        end
      end
    end
  end

  // ==========================================================================
  // Channels of the stimulus
  // ==========================================================================

  typedef struct {
    bit         started;
    int         band;
    int         data_enable;
    int         epoch;
    loop_mode_e mode;
    bit         switch_pending;
    int         switch_epoch;
    real        amplitude;
    real        noise;
    real        phase;
    real        frequency;
    real        code_offset;
    real        very_early_gain;
    real        very_late_gain;
    int         samples;
    int         ring;
    int         dumps;
  } channel_t;

  channel_t channels[NUM_CHANNELS];
  int       live    [           $];

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = uniform();
    u2 = uniform();
    if (u1 < 1.0e-12) u1 = 1.0e-12;
    return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
  endfunction

  function automatic int clip32(input real value);
    if (value > 2147483647.0) return 32'h7FFF_FFFF;
    if (value < -2147483648.0) return 32'h8000_0000;
    return int'(value);
  endfunction

  function automatic int header(input int kind, input int ch, input int band, input int flags);
    return (flags << 16) | (ch << 6) | (band << 4) | kind;
  endfunction

  // ==========================================================================
  // Sending records
  // ==========================================================================

  // A record is offered by the stimulus and driven by a clocked process, which
  // also takes it to the reference when the design accepts it.
  int         offer_words              [WORDS];
  loop_mode_e offer_mode;
  bit         offer_ring;
  bit         offer_pending = 1'b0;
  bit         first_after_reset = 1'b0;

  function automatic logic [RECORD_BEATS*BEAT_W-1:0] offer_data();
    logic [RECORD_BEATS*BEAT_W-1:0] data;
    for (int word = 0; word < WORDS; word++) begin
      data[32*word+:32] = offer_words[word];
    end
    return data;
  endfunction

  function automatic void take_offer();
    int                                     out   [OUT_WORDS];
    logic         [RECORD_BEATS*BEAT_W-1:0] data;
    stage_write_t                           write;

    for (int word = 0; word < WORDS; word++) begin
      data[32*word+:32] = offer_words[word];
    end
    accepted++;
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    accept_cycles.push_back(cycle);
    lref_record(offer_words, int'(offer_mode), out);
    if (model_on) begin
      int ch = (offer_words[0] >> 6) & 127;
      lmod_record(offer_words, model_out);
      if (model_watch[ch] && (offer_words[0] & 15) == int'(REC_DUMP) && model_out[0] != 0) begin
        model_rates_t rates;
        rates.channel      = ch;
        rates.carrier_rate = model_out[1];
        rates.code_rate    = model_out[2];
        model_expected.push_back(rates);
      end
    end
    if ((offer_words[0] & 15) == int'(REC_DUMP)) begin
      data[FLAG_BIT] = out[0][0];
    end
    if (offer_ring) begin
      ring_expected.push_back(data);
    end
    if (out[1] != 0) begin
      write.channel                   = (offer_words[0] >> 6) & 127;
      write.update                    = '0;
      write.update.valid              = out[2][0];
      write.update.epoch              = out[3];
      write.update.carrier_rate_valid = out[4][0];
      write.update.carrier_rate       = out[5];
      write.update.code_rate_valid    = out[6][0];
      write.update.code_rate          = out[7];
      write.update.slew_valid         = out[8][0];
      write.update.slew_value         = out[9];
      write.update.loop_mode_valid    = out[10][0];
      write.update.loop_mode          = loop_mode_e'(out[11][1:0]);
      stage_expected.push_back(write);
      if (out[8] != 0) slews++;
      if (out[10] != 0) begin
        int ch = write.channel;
        switches++;
        channels[ch].switch_pending = 1'b1;
        channels[ch].switch_epoch   = out[3];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (first_after_reset) begin
        dumps.valid     <= 1'b1;
        dumps.data      <= offer_data();
        dumps.side.mode <= offer_mode;
        dumps.side.ring <= offer_ring;
      end else begin
        dumps.valid <= 1'b0;
        offer_pending = 1'b0;
      end
    end else if (dumps.valid && dumps.ready) begin
      take_offer();
      dumps.valid <= 1'b0;
      offer_pending = 1'b0;
    end else if (first_after_reset) begin
      $error("tb_loop: no record taken in the first cycle after reset");
      errors++;
    end else if (offer_pending && !dumps.valid) begin
      dumps.valid     <= 1'b1;
      dumps.data      <= offer_data();
      dumps.side.mode <= offer_mode;
      dumps.side.ring <= offer_ring;
    end
    if (rst_n) begin
      first_after_reset = 1'b0;
    end
  end

  task automatic send(input int words[WORDS], input loop_mode_e mode, input bit to_ring);
    offer_words   = words;
    offer_mode    = mode;
    offer_ring    = to_ring;
    offer_pending = 1'b1;
    wait (!offer_pending);
  endtask

  task automatic send_command(input int ch, input int status_code, input int opcode,
                              input int epoch, input int low, input int high);
    int words[WORDS];
    words    = '{default: 0};
    words[0] = header(int'(REC_COMMAND), ch, 0, status_code) | (opcode << 24);
    words[1] = $urandom_range(255, 0);
    words[2] = epoch;
    words[3] = low;
    words[4] = high;
    send(words, channels[ch].mode, 1'b1);
  endtask

  task automatic send_stop(input int ch, input int reason);
    int words[WORDS];
    words    = '{default: 0};
    words[0] = header(int'(REC_CHANNEL_STOP), ch, 0, reason);
    words[2] = channels[ch].epoch;
    words[3] = $urandom;
    send(words, channels[ch].mode, 1'b1);
    channels[ch].started = 1'b0;
  endtask

  task automatic send_foreign();
    int words[WORDS];
    foreach (words[word]) words[word] = $urandom;
    words[0] = (words[0] & ~15) | 4;
    send(words, LOOP_OPEN, 1'b1);
  endtask

  // One dump of a channel, from its synthetic signal
  task automatic send_dump(input int ch, input int tap_pattern);
    int words[WORDS];
    real gains[5];
    real angle;
    channel_t c;

    c = channels[ch];

    // Mode in force: a switch from Tong applies unless a command changed the mode
    if (c.switch_pending && c.switch_epoch == c.epoch) begin
      if (c.mode == LOOP_TRACKING || c.mode == LOOP_TONG) c.mode = LOOP_TRACKING;
      c.switch_pending = 1'b0;
    end

    gains[0] = c.very_early_gain;
    gains[1] = 1.0 - 0.5 * (c.code_offset + 0.5);
    gains[2] = 1.0 - 0.5 * (c.code_offset < 0 ? -c.code_offset : c.code_offset);
    gains[3] = 1.0 - 0.5 * (0.5 - c.code_offset);
    gains[4] = c.very_late_gain;
    angle    = c.phase + c.frequency * c.epoch;

    words    = '{default: 0};
    words[0] = header(int'(REC_DUMP), ch, c.band, $urandom_range(255, 0) & 8'h9F);
    words[1] = c.epoch;
    words[2] = (c.samples & 24'hFF_FFFF) | ($urandom << 24);
    words[3] = $urandom;
    for (int tap = 0; tap < 5; tap++) begin
      words[4+2*tap] = clip32(c.amplitude * gains[tap] * $cos(angle) + c.noise * gauss());
      words[5+2*tap] = clip32(c.amplitude * gains[tap] * $sin(angle) + c.noise * gauss());
    end
    words[14] = $urandom;
    words[15] = $urandom;

    // Directed tap patterns
    case (tap_pattern)
      1: begin
        words[8] = 0;
        words[9] = 0;
      end
      2: begin
        words[6]  = 0;
        words[7]  = 0;
        words[10] = 0;
        words[11] = 0;
      end
      3: begin
        foreach (words[word]) if (word >= 4) words[word] = $urandom_range(3, 0) - 1;
      end
      4: begin
        foreach (words[word])
        if (word >= 4) words[word] = ($urandom_range(1, 0) == 1) ? 32'h8000_0000 : 32'h7FFF_FFFF;
      end
      5: begin
        int  octant = $urandom_range(7, 0);
        real scale = 2.0 ** $urandom_range(31, 0);
        words[8] = clip32(scale * $cos(TWO_PI * octant / 8.0));
        words[9] = clip32(scale * $sin(TWO_PI * octant / 8.0));
        words[6] = words[8];
        words[7] = words[9];
      end
      default: begin
      end
    endcase

    c.epoch++;
    c.dumps++;
    channels[ch] = c;
    send(words, c.mode, ($urandom_range(99, 0) < c.ring));
  endtask

  // ==========================================================================
  // Channel set-up
  // ==========================================================================

  // A LOOP_MODE command wins over a loop switch that names the same epoch
  function automatic void set_mode(input int ch, input loop_mode_e mode);
    channels[ch].mode = mode;
    if (channels[ch].switch_pending && channels[ch].switch_epoch == channels[ch].epoch) begin
      channels[ch].switch_pending = 1'b0;
    end
  endfunction

  // Configuration writes reach the reference at once and the design at the
  // next clock edge out of reset, ahead of any record offered after them.
  typedef struct {
    int        channel;
    loop_cfg_t value;
  } cfg_write_t;

  cfg_write_t cfg_writes[$];

  always @(posedge clk) begin
    cfg_valid <= 1'b0;
    if (rst_n && cfg_writes.size() != 0) begin
      cfg_write_t write;
      write = cfg_writes.pop_front();
      cfg_valid   <= 1'b1;
      cfg_channel <= CHANNEL_W'(write.channel);
      cfg         <= write.value;
    end
  end

  task automatic write_config(input int ch, input loop_cfg_t value);
    cfg_write_t write;
    write.channel = ch;
    write.value   = value;
    cfg_writes.push_back(write);
    lref_config(ch, value.data_enable, value.bandwidth, value.very_early, value.very_late,
                value.start_code_rate, value.start_carrier_rate, value.aiding, value.tong,
                value.tong_threshold, value.bump_limit);
  endtask

  task automatic write_table(input int entry, input int word, input logic [31:0] value);
    bandwidth_table[entry][word] = value;
    lref_table(entry, word, value);
    if (model_on) lmod_table(entry, word, value);
  endtask

  function automatic logic [31:0] random_coefficient(input int shift_low, input int shift_high);
    return {11'd0, 5'($urandom_range(shift_high, shift_low)), 16'($urandom)};
  endfunction

  task automatic random_table(input int shift_low, input int shift_high);
    for (int entry = 0; entry < BANDWIDTH_ENTRIES; entry++) begin
      for (int word = 0; word < 7; word++) begin
        write_table(entry, word, random_coefficient(shift_low, shift_high
                    ) | (word == 0 ? ($urandom_range(255, 0) << 24) : 0));
      end
      write_table(entry, 7, {
                  8'($urandom_range(60, 0)),
                  4'($urandom),
                  4'($urandom),
                  8'($urandom_range(80, 30)),
                  8'($urandom_range(50, 0))
                  });
    end
  endtask

  task automatic start_channel(input int ch, input loop_mode_e mode, input loop_cfg_t value);
    channel_t c;
    write_config(ch, value);
    c                = channels[ch];
    c.started        = 1'b1;
    c.band           = $urandom_range(2, 0);
    c.data_enable    = value.data_enable;
    c.epoch          = $urandom;
    c.mode           = mode;
    c.switch_pending = 1'b0;
    c.samples        = (c.band == 1) ? 10230 : ((c.band == 2) ? 40920 : 20460);
    c.dumps          = 0;
    channels[ch]     = c;
    send_command(ch, 0, int'(CMD_START), c.epoch, $urandom, $urandom);
  endtask

  function automatic loop_cfg_t random_config();
    loop_cfg_t value;
    value.data_enable        = $urandom_range(1, 0);
    value.bandwidth          = $urandom;
    value.very_early         = -16'($urandom_range(640, 128));
    value.very_late          = 16'($urandom_range(640, 128));
    value.start_code_rate    = $urandom_range(32'h1000_0000, 0);
    value.start_carrier_rate = $urandom;
    value.aiding             = $urandom;
    value.tong               = {16'($urandom), 8'($urandom_range(12, 2)), 8'($urandom_range(6, 1))};
    value.tong_threshold     = $urandom;
    value.bump_limit         = $urandom_range(6, 0);
    return value;
  endfunction

  function automatic void random_signal(input int ch);
    channels[ch].amplitude       = 2.0 ** (4.0 + 26.0 * uniform());
    channels[ch].noise           = channels[ch].amplitude * uniform() * 0.5;
    channels[ch].phase           = TWO_PI * uniform();
    channels[ch].frequency       = 0.2 * (uniform() - 0.5);
    channels[ch].code_offset     = uniform() - 0.5;
    channels[ch].very_early_gain = 1.4 * uniform();
    channels[ch].very_late_gain  = 1.4 * uniform();
    channels[ch].ring            = 90;
  endfunction

  // ==========================================================================
  // Checks after the traffic
  // ==========================================================================

  task automatic drain();
    int quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (ring_expected.size() == 0 && stage_expected.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic check_status(input int ch);
    int expected;
    status_channel <= CHANNEL_W'(ch);
    @(posedge clk);
    #0.1;
    expected = lref_status(ch);
    if (status.cn0 !== expected[7:0] || status.phase_lock !== expected[8] ||
        status.cn0_lock !== expected[9] || status.bandwidth !== expected[13:10]) begin
      $error("tb_loop: channel %0d status %p, expected C/N0 %0d lock %0d C/N0 lock %0d entry %0d",
             ch, status, expected[7:0], expected[8], expected[9], expected[13:10]);
      errors++;
    end
  endtask

  task automatic check_all_status();
    foreach (live[index]) check_status(live[index]);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Random mixture of records on several channels
  task automatic run_random(input int count, input bit resets);
    int next_reset = resets ? $urandom_range(600, 200) : -1;
    random_table(0, 31);
    for (int index = 0; index < 8; index++) begin
      live.push_back($urandom_range(NUM_CHANNELS - 1, 0));
    end
    while (accepted < count) begin
      int ch = live[$urandom_range(live.size()-1, 0)];
      int choice = $urandom_range(99, 0);
      if (resets && accepted >= next_reset) begin
        reset_in_traffic();
        next_reset = accepted + $urandom_range(600, 200);
        continue;
      end
      if (!channels[ch].started) begin
        random_signal(ch);
        start_channel(ch, loop_mode_e'($urandom_range(3, 0)), random_config());
      end else if (choice < 70) begin
        send_dump(ch, ($urandom_range(99, 0) < 5) ? $urandom_range(5, 1) : 0);
      end else if (choice < 88) begin
        int opcode = $urandom_range(8, 3);
        int status_code = ($urandom_range(99, 0) < 80) ? 0 : $urandom_range(5, 2);
        int low = $urandom;
        if (opcode == int'(CMD_LOOP_MODE) && status_code == 0) begin
          set_mode(ch, loop_mode_e'($urandom_range(3, 0)));
        end
        send_command(ch, status_code, opcode, channels[ch].epoch, low, $urandom);
      end else if (choice < 91) begin
        send_stop(ch, $urandom_range(3, 1));
      end else if (choice < 93) begin
        send_foreign();
      end else if (choice < 96) begin
        random_signal(ch);
      end else begin
        repeat ($urandom_range(200, 1)) @(posedge clk);
      end
    end
  endtask

  task automatic reset_in_traffic();
    int words[WORDS];
    repeat ($urandom_range(120, 0)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(6, 1)) @(posedge clk);
    ring_expected.delete();
    stage_expected.delete();
    lref_reset();
    cfg_writes.delete();
    for (int ch = 0; ch < NUM_CHANNELS; ch++) channels[ch].started = 1'b0;
    for (int entry = 0; entry < BANDWIDTH_ENTRIES; entry++) begin
      for (int word = 0; word < BANDWIDTH_WORDS; word++) begin
        lref_table(entry, word, bandwidth_table[entry][word]);
      end
    end
    random_signal(live[0]);
    write_config(live[0], random_config());
    channels[live[0]].started = 1'b1;
    channels[live[0]].epoch   = 5;
    channels[live[0]].mode    = LOOP_TRACKING;

    // A START is offered in the first cycle after reset and must be taken
    words    = '{default: 0};
    words[0] = header(int'(REC_COMMAND), live[0], 0, 0) | (int'(CMD_START) << 24);
    words[2] = 5;
    @(negedge clk);
    offer_words       = words;
    offer_mode        = LOOP_TRACKING;
    offer_ring        = 1'b1;
    offer_pending     = 1'b1;
    first_after_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    wait (!offer_pending);
  endtask

  // Directed discriminator patterns on one tracking channel
  task automatic run_discriminators();
    loop_cfg_t value;
    random_table(4, 20);
    for (int index = 0; index < 2; index++) begin
      int ch = index * (NUM_CHANNELS - 1);
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      value.data_enable = index;
      start_channel(ch, LOOP_TRACKING, value);
    end
    for (int round = 0; round < 600; round++) begin
      int ch = live[round%2];
      send_dump(ch, round % 6);
      if (round % 50 == 0) random_signal(ch);
    end
  endtask

  // Coefficient extremes, saturated rates and every sub-band
  task automatic run_filters();
    loop_cfg_t value;
    for (int entry = 0; entry < BANDWIDTH_ENTRIES; entry++) begin
      for (int word = 0; word < 7; word++) begin
        case (entry % 4)
          0: write_table(entry, word, 32'h0000_FFFF);
          1: write_table(entry, word, 32'h001F_FFFF);
          2: write_table(entry, word, random_coefficient(0, 3));
          default: write_table(entry, word, random_coefficient(10, 31));
        endcase
      end
      write_table(entry, 7, {8'd40, 4'((entry + 1) % 16), 4'((entry + 15) % 16), 8'd50, 8'd20});
    end
    for (int index = 0; index < 6; index++) begin
      int ch = (index * 5) % NUM_CHANNELS;
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      value.bandwidth = index * 3;
      if (index < 2) value.aiding = 32'hFFFF_FFFF;
      if (index == 2) value.start_code_rate = 32'h8000_0000;
      if (index == 3) value.start_carrier_rate = 32'h8000_0000;
      start_channel(ch, LOOP_TRACKING, value);
      channels[ch].band = index % 3;
      channels[ch].samples = 1024 + index * 5000;
    end
    for (int round = 0; round < 900; round++) begin
      int ch = live[round%live.size()];
      if (round % 97 == 5) begin
        send_command(ch, 0, int'(CMD_CARRIER), channels[ch].epoch, $urandom, 0);
      end else if (round % 89 == 7) begin
        send_command(ch, 0, int'(CMD_CODE_RATE), channels[ch].epoch, $urandom, 0);
      end else begin
        send_dump(ch, 0);
      end
    end
  endtask

  // C/N0 bands that overlap, with the estimate stepped up and down
  task automatic run_bandwidth();
    loop_cfg_t value;
    int        ch = NUM_CHANNELS / 2;
    int        entries               [                                                 $];
    int        levels                [] = '{46, 44, 38, 20, 20, 37, 46, 55, 44, 31, 22};
    int        wanted                [           ] = '{1, 1, 1, 0, 0, 0, 1, 2, 2, 1, 0};
    random_table(4, 20);
    write_table(0, 7, {8'd30, 4'd1, 4'd0, 8'd40, 8'd30});
    write_table(1, 7, {8'd35, 4'd2, 4'd0, 8'd48, 8'd35});
    write_table(2, 7, {8'd40, 4'd2, 4'd1, 8'd255, 8'd40});
    live.push_back(ch);
    random_signal(ch);
    value = random_config();
    value.bandwidth = 0;
    value.bump_limit = 0;
    start_channel(ch, LOOP_TRACKING, value);
    channels[ch].band = 0;
    channels[ch].samples = 20460;
    channels[ch].noise = 1000.0;
    channels[ch].frequency = 0.0;
    channels[ch].code_offset = 0.0;
    foreach (levels[index]) begin
      // A = sqrt(2 sigma^2 C/N0 T), with T = 1 ms
      channels[ch].amplitude = $sqrt(2.0 * 1.0e6 * (10.0 ** (levels[index] / 10.0)) * 1.0e-3);
      repeat (32) send_dump(ch, 0);
      drain();
      check_status(ch);
      status_channel <= CHANNEL_W'(ch);
      @(posedge clk);
      #0.1;
      entries.push_back(status.bandwidth);
      $display("tb_loop: set %0d dB-Hz, estimate %0d dB-Hz, entry %0d", levels[index], status.cn0,
               status.bandwidth);
    end
    foreach (wanted[index]) begin
      if (entries[index] != wanted[index]) begin
        $error("tb_loop: entries %p do not follow the bands with hysteresis, %p wanted", entries,
               wanted);
        errors++;
        break;
      end
    end
  endtask

  // Very early and very late taps above prompt, so the monitor slews
  task automatic run_bump();
    loop_cfg_t value;
    random_table(4, 20);
    for (int index = 0; index < 3; index++) begin
      int ch = index + 1;
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      value.bump_limit = 3 + index;
      start_channel(ch, LOOP_TRACKING, value);
      channels[ch].noise = channels[ch].amplitude * 0.05;
    end
    for (int round = 0; round < 600; round++) begin
      int ch = live[round%3];
      if (round % 60 == 0) begin
        channels[ch].very_early_gain = (round % 120 == 0) ? 1.6 : 0.2;
        channels[ch].very_late_gain  = (round % 120 == 0) ? 0.2 : 1.6;
      end
      if (round % 150 == 75) begin
        send_command(ch, 0, int'(CMD_TAP_OFFSETS), channels[ch].epoch, $urandom, $urandom);
      end
      send_dump(ch, 0);
    end
    if (slews < 10) begin
      $error("tb_loop: only %0d bump-jump slews", slews);
      errors++;
    end
  endtask

  // Dismissals on a weak cell and detection on a strong one
  task automatic run_tong();
    loop_cfg_t value;
    random_table(4, 20);
    for (int index = 0; index < 4; index++) begin
      int ch = 2 * index;
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      value.tong = {16'($signed(-16'd128 * (index + 1))), 8'd6, 8'd3};
      value.tong_threshold = 32'd100000;
      start_channel(ch, LOOP_TONG, value);
      channels[ch].amplitude = 20000.0;
      channels[ch].noise = 30000.0;
    end
    for (int round = 0; round < 800; round++) begin
      int ch = live[round%4];
      if (round == 400) begin
        foreach (live[index])
        channels[live[index]].amplitude = (index % 2 == 0) ? 300000.0 : 60000.0;
      end
      if (round % 200 == 150) begin
        set_mode(ch, LOOP_TONG);
        send_command(ch, 0, int'(CMD_LOOP_MODE), channels[ch].epoch, 0, 0);
      end
      send_dump(ch, 0);
    end
    if (slews < 4 || switches < 2) begin
      $error("tb_loop: Tong search gave %0d dismissals and %0d detections", slews, switches);
      errors++;
    end
  endtask

  // Open and bypass modes give no stage write
  task automatic run_bypass();
    loop_cfg_t value;
    random_table(4, 20);
    for (int index = 0; index < 4; index++) begin
      int ch = NUM_CHANNELS - 1 - index;
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      start_channel(ch, (index % 2 == 0) ? LOOP_BYPASS : LOOP_OPEN, value);
    end
    for (int round = 0; round < 500; round++) begin
      int ch = live[round%4];
      if (round % 40 == 13) begin
        send_command(ch, 0, int'(CMD_CARRIER), channels[ch].epoch, $urandom, 0);
      end
      send_dump(ch, 0);
    end
    if (stage_seen != 0 || stage_expected.size() != 0) begin
      $error("tb_loop: stage writes in open and bypass modes");
      errors++;
    end
  endtask

  // Back-to-back dumps of four channels with the outputs always ready
  task automatic run_throughput();
    loop_cfg_t value;
    int        count;
    random_table(4, 20);
    for (int index = 0; index < 4; index++) begin
      int ch = 3 * index;
      live.push_back(ch);
      random_signal(ch);
      value = random_config();
      start_channel(ch, LOOP_TRACKING, value);
    end
    count = accepted;
    first_accept = -1;
    for (int round = 0; round < 400; round++) begin
      send_dump(live[round%4], 0);
    end
    count = accepted - count;
    $display("tb_loop: %0d dumps in %0d cycles, one every %.2f cycles", count,
             last_accept - first_accept, real'(last_accept - first_accept) / real'(count - 1));
    if (last_accept - first_accept > 32 * (count - 1)) begin
      $error("tb_loop: fewer than one dump every 32 cycles");
      errors++;
    end
  endtask

  // Dumps of one channel back to back. Every gap must be 32 cycles, except
  // after the dump that closes a C/N0 window, whose close holds the channel.
  task automatic run_same_channel();
    localparam int WINDOW = 32;
    localparam int INTERVAL = 32;
    loop_cfg_t value;
    int        dumps;
    int        slow;
    longint    close_gap;
    random_table(4, 20);
    live.push_back(5);
    random_signal(5);
    value = random_config();
    start_channel(5, LOOP_TRACKING, value);
    accept_cycles.delete();
    dumps = 400;
    for (int round = 0; round < dumps; round++) begin
      send_dump(5, 0);
    end
    slow = 0;
    close_gap = 0;
    for (int index = 1; index < accept_cycles.size(); index++) begin
      longint gap;
      gap = accept_cycles[index] - accept_cycles[index-1];
      if (index % WINDOW == 0) begin
        if (gap > close_gap) close_gap = gap;
      end else if (gap > INTERVAL) begin
        slow++;
      end
    end
    $display("tb_loop: %0d dumps of one channel in %0d cycles, one every %.2f cycles",
             accept_cycles.size(), accept_cycles[$] - accept_cycles[0],
             real'(accept_cycles[$] - accept_cycles[0]) / real'(accept_cycles.size() - 1));
    $display("tb_loop: %0d gaps above %0d cycles, %0d cycles at most after a window close", slow,
             INTERVAL, close_gap);
    if (accept_cycles.size() != dumps) begin
      $error("tb_loop: %0d dumps taken of %0d", accept_cycles.size(), dumps);
      errors++;
    end
    if (slow != 0) begin
      $error("tb_loop: %0d dumps of one channel taken more than 32 cycles apart", slow);
      errors++;
    end
  endtask

  // Accumulators at their limits: the largest code rate pushed upward by the
  // DLL, carrier rates pushed past both ends, and rate commands whose seeds
  // are out of range. A wrap of the code accumulator would give a code rate
  // of 0.
  task automatic run_saturation();
    localparam int ENTRY = 9;
    loop_cfg_t value;
    int        bands [3] = '{0, 2, 1};
    random_table(4, 20);
    write_table(ENTRY, WORD_D1, 32'h0000_FFFF);
    write_table(ENTRY, WORD_D2, 32'h0000_FFFF);
    write_table(ENTRY, WORD_K1, {8'd40, 8'd0, 16'hFFFF});
    write_table(ENTRY, WORD_K2, 32'h0000_FFFF);
    write_table(ENTRY, WORD_K3, 32'h0004_FFFF);
    write_table(ENTRY, WORD_BANDS, {8'd40, 4'(ENTRY), 4'(ENTRY), 8'd255, 8'd0});
    for (int index = 0; index < 3; index++) begin
      int ch = 20 + index;
      live.push_back(ch);
      random_signal(ch);
      value                    = random_config();
      value.bandwidth          = ENTRY;
      value.bump_limit         = 0;
      value.start_code_rate    = (index == 2) ? 32'h4000_0000 : 32'h8000_0000;
      value.start_carrier_rate = (index == 0) ? 32'h7FFF_FFFF : 32'h8000_0000;
      value.aiding             = (index == 1) ? 32'hFFFF_FFFF : 32'h0000_0000;
      start_channel(ch, LOOP_TRACKING, value);
      channels[ch].band        = bands[index];
      channels[ch].noise       = channels[ch].amplitude * 0.02;
      channels[ch].frequency   = 0.0;
      channels[ch].phase       = (index == 0) ? 0.2 : -0.2;
      channels[ch].code_offset = 0.4;
    end
    watch_channel  = live[0];
    watch_rate_max = 32'h8000_0000;
    for (int round = 0; round < 600; round++) begin
      int ch = live[round%3];
      if (round % 101 == 50) begin
        send_command(ch, 0, int'(CMD_CODE_RATE), channels[ch].epoch,
                     (round % 2 == 0) ? 32'h8000_0000 : 32'hFFFF_FFFF, 0);
      end else if (round % 103 == 51) begin
        send_command(ch, 0, int'(CMD_CARRIER), channels[ch].epoch,
                     (round % 2 == 0) ? 32'h7FFF_FFFF : 32'h8000_0000, 0);
      end else begin
        send_dump(ch, 0);
      end
    end
    drain();
    $display("tb_loop: %0d code rates at the largest code rate, %0d below it",
             watch_rates - watch_low, watch_low);
    if (watch_rates < 150 || watch_low != 0) begin
      $error("tb_loop: the code rate left the largest code rate under an upward DLL push");
      errors++;
    end
  endtask

  // Estimates of weak signals against the moment estimate of the same prompt
  // magnitudes in double precision. A window whose shift leaves too little
  // headroom reads several dB high.
  task automatic run_cn0_low();
    localparam int WINDOWS = 40;
    localparam real NOISE = 1000.0;
    loop_cfg_t value;
    int        ch = 40;
    int        levels       [4] = '{0, 20, 25, 30};
    int        compared = 0;
    int        misses = 0;
    real       worst = 0.0;
    random_table(4, 20);
    for (int entry = 0; entry < BANDWIDTH_ENTRIES; entry++) begin
      write_table(entry, WORD_BANDS, {8'd40, 4'(entry), 4'(entry), 8'd255, 8'd0});
    end
    live.push_back(ch);
    random_signal(ch);
    value = random_config();
    start_channel(ch, LOOP_OPEN, value);
    channels[ch].band        = 0;
    channels[ch].samples     = 20460;
    channels[ch].noise       = NOISE;
    channels[ch].frequency   = 0.0;
    channels[ch].code_offset = 0.0;
    foreach (levels[level]) begin
      channels[ch].amplitude = (levels[level] == 0) ? 0.0 :
          $sqrt(2.0 * NOISE * NOISE * (10.0 ** (levels[level] / 10.0)) * 1.0e-3);
      for (int window = 0; window < WINDOWS; window++) begin
        real m2 = 0.0;
        real m4 = 0.0;
        real signal;
        real reference;
        bit  reference_valid;
        for (int dump = 0; dump < WINDOW_DUMPS_TB; dump++) begin
          real power;
          send_dump(ch, 0);
          power = real'(offer_words[8]) * real'(offer_words[8]) +
              real'(offer_words[9]) * real'(offer_words[9]);
          m2 += power / WINDOW_DUMPS_TB;
          m4 += power * power / WINDOW_DUMPS_TB;
        end
        drain();
        status_channel <= CHANNEL_W'(ch);
        @(posedge clk);
        #0.1;
        signal = 2.0 * m2 * m2 - m4;
        reference_valid = signal > 0.0 && m2 > $sqrt(signal);
        if (reference_valid) begin
          signal = $sqrt(signal);
          reference = 10.0 * $log10(signal / (m2 - signal) * 20.46e6 / 20460.0);
        end
        compared++;
        if (reference_valid != (status.cn0 != 0)) begin
          misses++;
        end else if (reference_valid) begin
          real error = real'(status.cn0) - reference;
          if (error < 0.0) error = -error;
          if (error > worst) worst = error;
          if (error > 1.5) misses++;
        end
        check_status(ch);
      end
    end
    // Strong windows whose spread is about one step of q, so S2 - r is a few
    // units and every unit of it shows in the estimate. These are compared
    // with the reference only.
    channels[ch].amplitude = 1.0e6;
    for (int window = 0; window < 16; window++) begin
      channels[ch].noise = 40.0 * (window % 8 + 1);
      repeat (WINDOW_DUMPS_TB) send_dump(ch, 0);
      drain();
      check_status(ch);
    end
    $display("tb_loop: %0d windows, %0d more than 1.5 dB from double precision, largest %.2f dB",
             compared, misses, worst);
    if (misses > 4) begin
      $error("tb_loop: %0d of %0d C/N0 estimates more than 1.5 dB from double precision", misses,
             compared);
      errors++;
    end
  endtask

  // Code sums at and near the largest code rate. The carrier coefficients
  // and D2 are zero, so the carrier rate, the aiding product A and c keep
  // their start values, with c = R 2^16 - A. The first three channels have
  // A within 128 of a multiple of 2^25 from below and a small positive DLL
  // term T(D1, D), so the low 25 bits of c - T(D1, D), of A and the
  // rounding 2^15 sum past 2^26 in every dump. A carry of two lost there
  // gives a code rate 0x400 low. The other channels carry across the low
  // bits in about half of their dumps. Carries are counted from the C
  // model's state.
  task automatic run_code_carry();
    localparam int ENTRY = 6;
    localparam int USED = 6;
    localparam int ROUNDS = 1200;
    localparam int BOUNDS = 5;
    loop_cfg_t value;
    int bands[USED] = '{0, 2, 1, 0, 2, 0};
    logic [31:0] code_rates[USED] = '{
        32'h8000_0000,
        32'h8000_0000,
        32'h4000_0000,
        32'h7FFF_FC00,
        32'h7FFF_FFFF,
        32'h8000_0000
    };
    logic [31:0] carriers[USED] = '{
        32'h03FF_FF80,
        32'h05FF_FFC1,
        32'h01FF_FFFF,
        32'h1234_5679,
        32'h0BAD_CAFE,
        32'h0000_0000
    };
    logic [31:0] aidings[USED] = '{
        32'h0001_0000,
        32'h0001_0000,
        32'h0001_0000,
        32'hFFFF_FFFF,
        32'h8000_0001,
        32'hC0DE_0001
    };
    int bounds[BOUNDS] = '{17, 25, 26, 34, 26};
    int carries[BOUNDS] = '{default: 0};
    int at_limit = 0;
    int near_limit = 0;

    model_on = 1'b1;
    lmod_reset();
    random_table(4, 20);
    for (int word = 0; word < 5; word++) write_table(ENTRY, word, (word == 0) ? {8'd40, 24'd0} : 0);
    write_table(ENTRY, WORD_D1, 32'h0000_0400);
    write_table(ENTRY, WORD_D2, 32'h0000_0000);
    write_table(ENTRY, WORD_BANDS, {8'd40, 4'(ENTRY), 4'(ENTRY), 8'd255, 8'd0});
    for (int index = 0; index < USED; index++) begin
      int ch = 30 + index;
      live.push_back(ch);
      random_signal(ch);
      value                    = random_config();
      value.data_enable        = 1'b1;
      value.bandwidth          = ENTRY;
      value.bump_limit         = 0;
      value.start_code_rate    = code_rates[index];
      value.start_carrier_rate = carriers[index];
      value.aiding             = aidings[index];
      lmod_config(ch, value.data_enable, value.bandwidth, value.very_early, value.very_late,
                  value.start_code_rate, value.start_carrier_rate, value.aiding, value.tong,
                  value.tong_threshold, value.bump_limit, int'(LOOP_TRACKING));
      model_watch[ch] = 1'b1;
      start_channel(ch, LOOP_TRACKING, value);
      channels[ch].band      = bands[index];
      channels[ch].samples   = (bands[index] == 1) ? 10230 : ((bands[index] == 2) ? 40920 : 20460);
      channels[ch].amplitude = 2.0 ** 24;
      channels[ch].noise     = 0.0;
      channels[ch].frequency = 0.0;
    end
    for (int round = 0; round < ROUNDS; round++) begin
      int            index = round % USED;
      int            ch = 30 + index;
      logic   [31:0] largest;
      longint        code;
      longint        aid;
      longint        mask;

      // D = -1.5 x code offset in 2^-15, from 2 to 30 on the first channels
      if (index < 3) begin
        channels[ch].code_offset = -1.5 * real'($urandom_range(30, 2)) / 32768.0;
      end else begin
        channels[ch].code_offset = 0.6 * (uniform() - 0.5);
      end
      send_dump(ch, 0);
      if (model_out[0] == 0) continue;

      // u + 2^15 = (c - T(D1, D)) + A(Rc) + 2^15, with T(D1, D) = 1024 D
      code = {model_out[4], model_out[3]} - 1024 * longint'(model_out[9]);
      aid  = (longint'({1'b0, aidings[index]}) * longint'($signed(model_out[1]))) >>> 16;
      for (int bound = 0; bound < BOUNDS - 1; bound++) begin
        mask = (longint'(1) << bounds[bound]) - 1;
        if ((code & mask) + (aid & mask) + 32768 > mask) carries[bound]++;
      end
      mask = (longint'(1) << 25) - 1;
      if ((code & mask) + (aid & mask) + 32768 >= (longint'(1) << 26)) carries[BOUNDS-1]++;
      largest = (channels[ch].band == 1) ? 32'h4000_0000 : 32'h8000_0000;
      if (model_out[2] == largest) at_limit++;
      else if (largest - model_out[2] < 32'h800) near_limit++;
    end
    drain();
    $display("tb_loop: %0d code rates at the largest, %0d within 0x800 below it", at_limit,
             near_limit);
    $display("tb_loop: carries into bits 17, 25, 26 and 34: %0d %0d %0d %0d", carries[0],
             carries[1], carries[2], carries[3]);
    $display("tb_loop: %0d low 25-bit sums past 2^26", carries[BOUNDS-1]);
    $display("tb_loop: %0d stage writes checked against the C model", model_checked);
    if (model_checked < ROUNDS || model_expected.size() != 0) begin
      $error("tb_loop: %0d of %0d model updates checked", model_checked, ROUNDS);
      errors++;
    end
    if (at_limit < 100 || near_limit < 100) begin
      $error("tb_loop: too few code rates at or near the largest rate");
      errors++;
    end
    foreach (carries[bound]) begin
      if (carries[bound] < 100) begin
        $error("tb_loop: only %0d code sums carry into bit %0d", carries[bound], bounds[bound]);
        errors++;
      end
    end
  endtask

  // A steady phase error of about half a cycle through K3 alone pushes the
  // frequency-rate accumulator a past its limit after about 65,700 dumps.
  // a must then hold at 2^47 - 1, so v and the carrier rate stay at their
  // limits, where a wrap of a would turn the carrier rate round. The run
  // goes on for 400 dumps after the C model first limits a.
  task automatic run_rate_limit();
    localparam int ENTRY = 11;
    localparam int AFTER = 400;
    localparam int DUMPS_MAX = 70000;
    loop_cfg_t value;
    int        ch = 9;
    int        limited_a;
    int        limited_v;
    int        limited_c;
    int        first = -1;
    int        dumps = 0;
    int        turned = 0;

    model_on = 1'b1;
    lmod_reset();
    random_table(4, 20);
    for (int word = 0; word < 7; word++) write_table(ENTRY, word, (word == 0) ? {8'd40, 24'd0} : 0);
    write_table(ENTRY, WORD_K3, 32'h0000_FFFF);
    write_table(ENTRY, WORD_BANDS, {8'd40, 4'(ENTRY), 4'(ENTRY), 8'd255, 8'd0});
    live.push_back(ch);
    random_signal(ch);
    value                    = random_config();
    value.data_enable        = 1'b1;
    value.bandwidth          = ENTRY;
    value.bump_limit         = 0;
    value.start_carrier_rate = 0;
    value.start_code_rate    = 32'h1000_0000;
    value.aiding             = 0;
    lmod_config(ch, value.data_enable, value.bandwidth, value.very_early, value.very_late,
                value.start_code_rate, value.start_carrier_rate, value.aiding, value.tong,
                value.tong_threshold, value.bump_limit, int'(LOOP_TRACKING));
    model_watch[ch] = 1'b1;
    start_channel(ch, LOOP_TRACKING, value);
    channels[ch].band        = 0;
    channels[ch].samples     = 20460;
    channels[ch].amplitude   = 2.0 ** 20;
    channels[ch].noise       = 0.0;
    channels[ch].frequency   = 0.0;
    channels[ch].phase       = 0.499 * TWO_PI;
    channels[ch].code_offset = 0.0;
    while (dumps < DUMPS_MAX && (first < 0 || dumps < first + AFTER)) begin
      send_dump(ch, 0);
      dumps++;
      lmod_saturations(limited_a, limited_v, limited_c);
      if (first < 0 && limited_a != 0) first = dumps;
      if (first >= 0 && model_out[1] != 32'h7FFF_FFFF) turned++;
    end
    drain();
    $display("tb_loop: a first held at its limit by dump %0d of %0d, %0d updates with a held",
             first, dumps, limited_a);
    $display("tb_loop: %0d stage writes checked against the C model", model_checked);
    if (first < 0 || limited_a < AFTER) begin
      $error("tb_loop: the frequency-rate accumulator did not reach its limit");
      errors++;
    end
    if (turned != 0) begin
      $error("tb_loop: %0d carrier rates left the limit after a was held", turned);
      errors++;
    end
    if (model_checked != dumps || model_expected.size() != 0) begin
      $error("tb_loop: %0d of %0d model updates checked", model_checked, dumps);
      errors++;
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    lref_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "random":         run_random(records_wanted, 1'b0);
      "reset":          run_random(records_wanted, 1'b1);
      "discriminators": run_discriminators();
      "filters":        run_filters();
      "bandwidth":      run_bandwidth();
      "bump":           run_bump();
      "tong":           run_tong();
      "bypass":         run_bypass();
      "throughput":     run_throughput();
      "same_channel":   run_same_channel();
      "saturation":     run_saturation();
      "cn0_low":        run_cn0_low();
      "code_carry":     run_code_carry();
      "rate_limit":     run_rate_limit();
      default:          $fatal(1, "tb_loop: unknown test %s", test);
    endcase

    drain();
    check_all_status();
    $display(
        "tb_loop: %0d records taken, %0d on the ring, %0d stage writes, %0d slews, %0d switches",
        accepted, ring_seen, stage_seen, slews, switches);
    if (errors != 0) begin
      $fatal(1, "tb_loop: FAILED with %0d errors", errors);
    end
    $display("tb_loop: PASSED");
    $finish;
  end

endmodule
