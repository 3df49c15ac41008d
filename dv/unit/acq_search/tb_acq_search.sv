// ============================================================================
// tb_acq_search.sv : acquisition search path against its own reference
// ============================================================================

module tb_acq_search;
  timeunit 1ns; timeprecision 1ps;
  import kg_pkg::*;
  import kg_acq_accum_pkg::*;
  import kg_acq_dpi::*;

  parameter int FFT_MAX_POINTS = 16384;

  localparam int WORD_ADDR_W = $clog2(FFT_MAX_POINTS / 2);
  localparam int CACHE_WORDS = FFT_MAX_POINTS / 2;
  localparam int CYCLE_BUDGET = 4_000_000;
  localparam int POINTS_MAX = 16384;
  localparam int REPLICA_EXPONENT = 12;
  localparam int REPLICA_SCALE = 1 << REPLICA_EXPONENT;

  // ==========================================================================
  // Clock, reset and bookkeeping
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   clear = 1'b0;
  longint cycle = 0;
  int     errors = 0;
  int     checks = 0;
  string  mode = "accum";
  int     seed = 1;

  always #0.87 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_BUDGET) begin
      $display("FAIL tb_acq_search: cycle budget of %0d spent (watchdog)", CYCLE_BUDGET);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= 50) $error("%0d: %s", cycle, message);
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Mixer table, round(127 cos(2 pi k / 64)) and round(127 sin(2 pi k / 64))
  function automatic int table_cos(input int k);
    return int'(127.0 * $cos(2.0 * 3.14159265358979323846 * k / 64.0));
  endfunction

  function automatic int table_sin(input int k);
    return int'(127.0 * $sin(2.0 * 3.14159265358979323846 * k / 64.0));
  endfunction

  // ==========================================================================
  // Units
  // ==========================================================================

  kg_if_acq_frame doppler_in ();
  kg_if_acq_frame doppler_out ();
  kg_if_acq_frame spectrum_in ();
  kg_if_acq_frame product_out ();
  kg_if_acq_frame build_in ();
  kg_if_acq_frame build_frames ();
  kg_if_acq_frame forward_out ();
  kg_if_acq_frame inverse_out ();
  kg_if_acq_frame replica_out ();
  kg_if_codemem codemem ();

  logic [31:0] doppler_frequency;

  kg_acq_doppler u_doppler (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .frequency(doppler_frequency),
      .samples  (doppler_in),
      .mixed    (doppler_out)
  );

  // Cache, shared by the product, the build and the testbench
  logic [            3:0] cache_slot;
  logic [ ACQ_SIZE_W-1:0] cache_size_log2;
  logic                   slot_exists;
  logic                   slot_ready;
  logic [  ACQ_EXP_W-1:0] slot_exponent;
  logic [WORD_ADDR_W-1:0] slot_base;
  logic                   tb_build_begin;
  logic                   tb_build_end;
  logic [  ACQ_EXP_W-1:0] tb_build_exponent;
  logic                   build_end;
  logic [  ACQ_EXP_W-1:0] build_exponent;
  logic                   cache_read_enable;
  logic [WORD_ADDR_W-1:0] cache_read_address;
  logic [           63:0] cache_read_data;
  logic                   cache_write_enable;
  logic [WORD_ADDR_W-1:0] cache_write_address;
  logic [           63:0] cache_write_data;
  logic                   tb_read_enable;
  logic [WORD_ADDR_W-1:0] tb_read_address;
  logic                   tb_write_enable;
  logic [WORD_ADDR_W-1:0] tb_write_address;
  logic [           63:0] tb_write_data;
  logic                   product_read_enable;
  logic [WORD_ADDR_W-1:0] product_read_address;
  logic                   build_write_enable;
  logic [WORD_ADDR_W-1:0] build_write_address;
  logic [           63:0] build_write_data;
  logic                   build_done;
  logic [  ACQ_EXP_W-1:0] build_done_exponent;
  logic                   build_saturated;
  logic                   build_start;
  logic                   product_enable;

  assign cache_read_enable   = tb_read_enable || product_read_enable;
  assign cache_read_address  = tb_read_enable ? tb_read_address : product_read_address;
  assign cache_write_enable  = tb_write_enable || build_write_enable;
  assign cache_write_address = tb_write_enable ? tb_write_address : build_write_address;
  assign cache_write_data    = tb_write_enable ? tb_write_data : build_write_data;
  assign build_end           = tb_build_end || build_done;
  assign build_exponent      = build_done ? build_done_exponent : tb_build_exponent;

  kg_acq_cache #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_cache (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (cache_slot),
      .size_log2     (cache_size_log2),
      .slot_exists   (slot_exists),
      .slot_ready    (slot_ready),
      .slot_exponent (slot_exponent),
      .slot_base     (slot_base),
      .build_begin   (tb_build_begin),
      .build_end     (build_end),
      .build_exponent(build_exponent),
      .read_enable   (cache_read_enable),
      .read_address  (cache_read_address),
      .read_data     (cache_read_data),
      .write_enable  (cache_write_enable),
      .write_address (cache_write_address),
      .write_data    (cache_write_data)
  );

  kg_acq_spectrum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_spectrum (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .enable       (product_enable),
      .slot_base    (slot_base),
      .slot_exponent(slot_exponent),
      .read_enable  (product_read_enable),
      .read_address (product_read_address),
      .read_data    (cache_read_data),
      .spectrum     (spectrum_in),
      .product      (product_out)
  );

  kg_acq_spectrum_build #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_build (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (build_start),
      .slot_base    (slot_base),
      .spectrum     (build_frames),
      .write_enable (build_write_enable),
      .write_address(build_write_address),
      .write_data   (build_write_data),
      .done         (build_done),
      .exponent     (build_done_exponent),
      .saturated    (build_saturated)
  );

  // Power, accumulator and peaks
  logic                             accum_start;
  logic            [ACQ_SIZE_W-1:0] accum_size_log2;
  logic            [   BLOCK_W-1:0] accum_blocks;
  logic            [     BIN_W-1:0] accum_bins;
  logic            [          13:0] accum_window;
  logic                             power_valid;
  logic                             power_first;
  logic                             power_last;
  logic                             power_train;
  logic            [ ACQ_EXP_W-1:0] power_exponent;
  logic                             power_saturated;
  power_pair_t                      power_value;
  logic                             item_valid;
  acq_item_t                        item;
  logic                             accum_busy;
  logic                             bin_valid;
  logic                             bin_ready;
  acq_bin_result_t                  bin_result;
  logic                             summary_valid;
  logic                             summary_ready;
  acq_bin_result_t                  summary;

  kg_acq_power u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .frame        (inverse_out),
      .out_valid    (power_valid),
      .out_first    (power_first),
      .out_last     (power_last),
      .out_train    (power_train),
      .out_exponent (power_exponent),
      .out_saturated(power_saturated),
      .out_power    (power_value)
  );

  kg_acq_accum #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_accum (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .start       (accum_start),
      .size_log2   (accum_size_log2),
      .block_count (accum_blocks),
      .bin_count   (accum_bins),
      .in_valid    (power_valid),
      .in_first    (power_first),
      .in_last     (power_last),
      .in_train    (power_train),
      .in_exponent (power_exponent),
      .in_saturated(power_saturated),
      .in_power    (power_value),
      .item_valid  (item_valid),
      .item        (item),
      .busy        (accum_busy)
  );

  kg_acq_peak u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (accum_start),
      .size_log2    (accum_size_log2),
      .window       (accum_window),
      .item_valid   (item_valid),
      .item         (item),
      .bin_valid    (bin_valid),
      .bin_ready    (bin_ready),
      .bin_result   (bin_result),
      .summary_valid(summary_valid),
      .summary_ready(summary_ready),
      .summary      (summary)
  );

  // Replica
  logic [           6:0][31:0] replica_code;
  logic [ACQ_SIZE_W-1:0]       replica_size_log2;
  logic                        replica_fits;
  logic                        replica_start;
  logic                        replica_busy;

  kg_acq_replica u_replica (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .code     (replica_code),
      .size_log2(replica_size_log2),
      .code_fits(replica_fits),
      .start    (replica_start),
      .busy     (replica_busy),
      .replica  (replica_out),
      .codemem  (codemem)
  );

  // Forward transform, fed by the replica in a code build
  logic forward_idle;
  logic code_chain = 1'b0;

  localparam int FFT_GROUPS = kg_acq_fft_pkg::clear_groups(FFT_MAX_POINTS);

  kg_acq_fft_forward #(
      .FFT_MAX_POINTS(FFT_MAX_POINTS)
  ) u_forward (
      .clk        (clk),
      .group_rst_n({FFT_GROUPS{rst_n}}),
      .group_clear({FFT_GROUPS{clear}}),
      .in         (replica_out),
      .out        (forward_out),
      .idle       (forward_idle)
  );

  assign build_frames.valid     = code_chain ? forward_out.valid : build_in.valid;
  assign build_frames.first     = code_chain ? forward_out.first : build_in.first;
  assign build_frames.last      = code_chain ? forward_out.last : build_in.last;
  assign build_frames.train     = code_chain ? forward_out.train : build_in.train;
  assign build_frames.size_log2 = code_chain ? forward_out.size_log2 : build_in.size_log2;
  assign build_frames.tag       = code_chain ? forward_out.tag : build_in.tag;
  assign build_frames.exponent  = code_chain ? forward_out.exponent : build_in.exponent;
  assign build_frames.saturated = code_chain ? forward_out.saturated : build_in.saturated;
  assign build_frames.sample    = code_chain ? forward_out.sample : build_in.sample;

  // ==========================================================================
  // Frame drivers
  // ==========================================================================

  task automatic idle_frame_inputs();
    doppler_in.valid = 1'b0;
    doppler_in.first = 1'b0;
    doppler_in.last = 1'b0;
    doppler_in.train = 1'b0;
    doppler_in.size_log2 = '0;
    doppler_in.tag = '0;
    doppler_in.exponent = '0;
    doppler_in.saturated = 1'b0;
    doppler_in.sample = '0;
    spectrum_in.valid = 1'b0;
    spectrum_in.first = 1'b0;
    spectrum_in.last = 1'b0;
    spectrum_in.train = 1'b0;
    spectrum_in.size_log2 = '0;
    spectrum_in.tag = '0;
    spectrum_in.exponent = '0;
    spectrum_in.saturated = 1'b0;
    spectrum_in.sample = '0;
    build_in.valid = 1'b0;
    build_in.first = 1'b0;
    build_in.last = 1'b0;
    build_in.train = 1'b0;
    build_in.size_log2 = '0;
    build_in.tag = '0;
    build_in.exponent = '0;
    build_in.saturated = 1'b0;
    build_in.sample = '0;
    inverse_out.valid = 1'b0;
    inverse_out.first = 1'b0;
    inverse_out.last = 1'b0;
    inverse_out.train = 1'b0;
    inverse_out.size_log2 = '0;
    inverse_out.tag = '0;
    inverse_out.exponent = '0;
    inverse_out.saturated = 1'b0;
    inverse_out.sample = '0;
  endtask

  // ==========================================================================
  // Doppler mixer
  // ==========================================================================

  typedef struct {
    logic                       first;
    logic                       last;
    logic                       train;
    logic [ACQ_FRAME_TAG_W-1:0] tag;
    logic [ACQ_EXP_W-1:0]       exponent;
    int                         value[2][2];  // [lane][I, Q]
  } pair_expect_t;

  pair_expect_t doppler_expected  [$];
  int           doppler_pairs = 0;

  task automatic doppler_test();
    int frames;
    frames = 8;
    for (int frame = 0; frame < frames; frame++) begin
      int size_log2;
      int points;
      logic [31:0] frequency;
      logic [7:0] tag;
      logic [7:0] exponent;
      size_log2 = random_range(10, 11);
      points = 1 << size_log2;
      frequency = $urandom();
      tag = 8'($urandom());
      exponent = 8'($urandom_range(0, 30));
      if (frame == 0) frequency = '0;
      if (frame == 1) frequency = 32'h8000_0000;
      if (frame == 2) frequency = 32'hFFFF_FFFF;
      for (int t = 0; t < points / 2; t++) begin
        pair_expect_t expect_pair;
        @(negedge clk);
        doppler_frequency    = (t == 0) ? frequency : 32'($urandom());
        doppler_in.valid     = 1'b1;
        doppler_in.first     = (t == 0);
        doppler_in.last      = (t == points / 2 - 1);
        doppler_in.train     = (frame == 3);
        doppler_in.size_log2 = ACQ_SIZE_W'(size_log2);
        doppler_in.tag       = tag;
        doppler_in.exponent  = exponent;
        doppler_in.saturated = 1'b0;
        expect_pair.first    = (t == 0);
        expect_pair.last     = (t == points / 2 - 1);
        expect_pair.train    = (frame == 3);
        expect_pair.tag      = tag;
        expect_pair.exponent = exponent;
        for (int lane = 0; lane < 2; lane++) begin
          int level_i;
          int level_q;
          logic [31:0] theta;
          int k;
          level_i = random_range(-8, 7);
          level_q = random_range(-8, 7);
          theta = 32'(longint'(2 * t + lane) * longint'(frequency));
          k = int'(theta[31:26]);
          if (frame == 4) begin
            level_i = (lane == 0) ? -8 : 7;
            level_q = (lane == 0) ? -8 : -8;
          end
          doppler_in.sample[lane].i  = ACQ_DATA_W'(level_i);
          doppler_in.sample[lane].q  = ACQ_DATA_W'(level_q);
          expect_pair.value[lane][0] = level_i * table_cos(k) + level_q * table_sin(k);
          expect_pair.value[lane][1] = level_q * table_cos(k) - level_i * table_sin(k);
        end
        doppler_expected.push_back(expect_pair);
      end
      // Gaps between some frames
      if (frame % 3 == 2) begin
        @(negedge clk);
        doppler_in.valid = 1'b0;
        repeat (random_range(0, 5)) @(negedge clk);
      end
    end
    @(negedge clk);
    doppler_in.valid = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && doppler_out.valid) begin
      if (doppler_expected.size() == 0) begin
        fail("Doppler: output without input");
      end else begin
        pair_expect_t expect_pair;
        expect_pair = doppler_expected.pop_front();
        doppler_pairs++;
        if (doppler_out.first !== expect_pair.first || doppler_out.last !== expect_pair.last ||
            doppler_out.train !== expect_pair.train || doppler_out.tag !== expect_pair.tag ||
            doppler_out.exponent !== expect_pair.exponent)
          fail($sformatf("Doppler: frame fields of pair %0d differ", doppler_pairs));
        for (int lane = 0; lane < 2; lane++) begin
          checks++;
          if ($signed(
                  doppler_out.sample[lane].i
              ) != expect_pair.value[lane][0] || $signed(
                  doppler_out.sample[lane].q
              ) != expect_pair.value[lane][1])
            fail($sformatf(
                 "Doppler: pair %0d lane %0d got (%0d, %0d), expected (%0d, %0d)",
                 doppler_pairs,
                 lane,
                 $signed(
                     doppler_out.sample[lane].i
                 ),
                 $signed(
                     doppler_out.sample[lane].q
                 ),
                 expect_pair.value[lane][0],
                 expect_pair.value[lane][1]
                 ));
        end
      end
    end
  end

  // ==========================================================================
  // Cache slot table
  // ==========================================================================

  bit          ref_slot_valid   [         16];
  int          ref_slot_size    [         16];
  int          ref_slot_exponent[         16];
  logic [63:0] ref_cache        [CACHE_WORDS];

  function automatic bit ref_exists(input int slot, input int size_log2);
    return ((slot + 1) << size_log2) <= 2 * FFT_MAX_POINTS;
  endfunction

  task automatic cache_begin(input int slot, input int size_log2);
    @(negedge clk);
    cache_slot      = 4'(slot);
    cache_size_log2 = ACQ_SIZE_W'(size_log2);
    tb_build_begin  = 1'b1;
    for (int entry = 0; entry < 16; entry++) begin
      int begin_point;
      int end_point;
      begin_point = entry << ref_slot_size[entry];
      end_point   = (entry + 1) << ref_slot_size[entry];
      if (ref_slot_valid[entry] && begin_point < ((slot + 1) << size_log2) &&
          (slot << size_log2) < end_point)
        ref_slot_valid[entry] = 0;
    end
    ref_slot_valid[slot] = 0;
    @(negedge clk);
    tb_build_begin = 1'b0;
  endtask

  task automatic cache_end(input int slot, input int size_log2, input int exponent);
    @(negedge clk);
    cache_slot              = 4'(slot);
    cache_size_log2         = ACQ_SIZE_W'(size_log2);
    tb_build_end            = 1'b1;
    tb_build_exponent       = 8'(exponent);
    ref_slot_valid[slot]    = 1;
    ref_slot_size[slot]     = size_log2;
    ref_slot_exponent[slot] = exponent;
    @(negedge clk);
    tb_build_end = 1'b0;
  endtask

  task automatic cache_query(input int slot, input int size_log2);
    bit exists;
    bit ready;
    @(negedge clk);
    cache_slot      = 4'(slot);
    cache_size_log2 = ACQ_SIZE_W'(size_log2);
    #0.1;
    exists = ref_exists(slot, size_log2);
    ready  = exists && ref_slot_valid[slot] && ref_slot_size[slot] == size_log2;
    checks++;
    if (slot_exists !== exists || slot_ready !== ready)
      fail($sformatf(
           "cache: slot %0d at N 2^%0d exists %0b ready %0b, expected %0b %0b",
           slot,
           size_log2,
           slot_exists,
           slot_ready,
           exists,
           ready
           ));
    if (ready && slot_exponent !== 8'(ref_slot_exponent[slot]))
      fail(
          $sformatf(
          "cache: slot %0d exponent %0d, expected %0d", slot, slot_exponent, ref_slot_exponent[slot]
          ));
    if (exists && slot_base !== WORD_ADDR_W'((slot << size_log2) / 4))
      fail($sformatf("cache: slot %0d base %0d", slot, slot_base));
  endtask

  task automatic cache_write_slot(input int slot, input int size_log2);
    int base;
    base = (slot << size_log2) / 4;
    for (int word = 0; word < (1 << size_log2) / 4; word++) begin
      logic [63:0] data;
      for (int point = 0; point < 4; point++) begin
        int code_i;
        int code_q;
        code_i = random_range(-127, 127);
        code_q = random_range(-127, 127);
        if (word == 0) begin
          code_i = (point < 2) ? 127 : -127;
          code_q = (point % 2 == 0) ? -127 : 127;
        end
        data[16*point+:16] = {8'(code_q), 8'(code_i)};
      end
      @(negedge clk);
      tb_write_enable  = 1'b1;
      tb_write_address = WORD_ADDR_W'(base + word);
      tb_write_data    = data;
      ref_cache[base+word] = data;
    end
    @(negedge clk);
    tb_write_enable = 1'b0;
  endtask

  task automatic cache_test();
    int size_log2_max;
    size_log2_max = $clog2(FFT_MAX_POINTS);
    // Directed: mismatch of N, overlap, missing slots
    cache_begin(0, size_log2_max);
    cache_end(0, size_log2_max, 17);
    cache_query(0, size_log2_max);
    cache_query(0, 10);
    cache_query(1, size_log2_max);
    cache_query(2, size_log2_max);
    cache_begin(3, 10);
    cache_end(3, 10, 5);
    cache_query(3, 10);
    cache_query(0, size_log2_max);
    cache_begin(1, 11);
    cache_end(1, 11, 9);
    cache_query(3, 10);
    cache_query(1, 11);
    cache_query(15, 10);
    cache_query(15, 11);
    cache_query(15, 12);
    // Random
    for (int round = 0; round < 60; round++) begin
      int size_log2;
      int slots;
      int slot;
      size_log2 = random_range(10, size_log2_max);
      slots = (2 * FFT_MAX_POINTS) >> size_log2;
      slot = random_range(0, ((slots < 16) ? slots : 16) - 1);
      if ($urandom_range(0, 1)) begin
        cache_begin(slot, size_log2);
        if ($urandom_range(0, 3) != 0) cache_end(slot, size_log2, random_range(0, 60));
      end
      cache_query(random_range(0, 15), random_range(10, size_log2_max));
      cache_query(slot, size_log2);
    end
  endtask

  // ==========================================================================
  // Product with the cached spectrum
  // ==========================================================================

  pair_expect_t product_expected  [$];
  int           product_pairs = 0;

  task automatic spectrum_test();
    int size_log2_max;
    size_log2_max = $clog2(FFT_MAX_POINTS);
    for (int round = 0; round < 4; round++) begin
      int size_log2;
      int points;
      int slots;
      int slot;
      int exponent_c;
      int frames;
      size_log2 = (round == 3) ? size_log2_max : random_range(10, 11);
      points = 1 << size_log2;
      slots = (2 * FFT_MAX_POINTS) >> size_log2;
      slot = random_range(0, ((slots < 16) ? slots : 16) - 1);
      exponent_c = random_range(0, 40);
      frames = (round == 3) ? 1 : 3;
      cache_begin(slot, size_log2);
      cache_write_slot(slot, size_log2);
      cache_end(slot, size_log2, exponent_c);
      cache_query(slot, size_log2);
      product_enable = 1'b1;
      for (int frame = 0; frame < frames; frame++) begin
        int exponent_f;
        logic saturated;
        logic [7:0] tag;
        exponent_f = random_range(0, 40);
        saturated = 1'($urandom_range(0, 1));
        tag = 8'($urandom());
        for (int t = 0; t < points / 2; t++) begin
          pair_expect_t expect_pair;
          @(negedge clk);
          spectrum_in.valid     = 1'b1;
          spectrum_in.first     = (t == 0);
          spectrum_in.last      = (t == points / 2 - 1);
          spectrum_in.train     = (frame == 0);
          spectrum_in.size_log2 = ACQ_SIZE_W'(size_log2);
          spectrum_in.tag       = tag;
          spectrum_in.exponent  = 8'(exponent_f);
          spectrum_in.saturated = (t == points / 2 - 1) ? saturated : 1'b0;
          expect_pair.first     = (t == 0);
          expect_pair.last      = (t == points / 2 - 1);
          expect_pair.train     = (frame == 0);
          expect_pair.tag       = tag;
          expect_pair.exponent  = 8'(exponent_f + exponent_c + 8);
          for (int lane = 0; lane < 2; lane++) begin
            int position;
            logic [63:0] word;
            int code_i;
            int code_q;
            int x_i;
            int x_q;
            position = 2 * t + lane;
            word = ref_cache[(slot<<size_log2)/4+position/4];
            code_i = $signed(word[16*(position%4)+:8]);
            code_q = $signed(word[16*(position%4)+8+:8]);
            x_i = random_range(-32767, 32767);
            x_q = random_range(-32767, 32767);
            if (t < 4) begin
              x_i = (t % 2 == 0) ? -32767 : 32767;
              x_q = (lane == 0) ? -32767 : 32767;
            end
            spectrum_in.sample[lane].i = ACQ_DATA_W'(x_i);
            spectrum_in.sample[lane].q = ACQ_DATA_W'(x_q);
            expect_pair.value[lane][0] = (x_i * code_i + x_q * code_q + 128) >>> 8;
            expect_pair.value[lane][1] = (x_q * code_i - x_i * code_q + 128) >>> 8;
          end
          product_expected.push_back(expect_pair);
        end
      end
      @(negedge clk);
      spectrum_in.valid = 1'b0;
      repeat (10) @(posedge clk);
      product_enable = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && product_out.valid) begin
      if (product_expected.size() == 0) begin
        fail("product: output without input");
      end else begin
        pair_expect_t expect_pair;
        expect_pair = product_expected.pop_front();
        product_pairs++;
        if (product_out.first !== expect_pair.first || product_out.last !== expect_pair.last ||
            product_out.train !== expect_pair.train || product_out.tag !== expect_pair.tag ||
            product_out.exponent !== expect_pair.exponent)
          fail($sformatf(
               "product: frame fields of pair %0d differ (exponent %0d, expected %0d)",
               product_pairs,
               product_out.exponent,
               expect_pair.exponent
               ));
        for (int lane = 0; lane < 2; lane++) begin
          checks++;
          if ($signed(
                  product_out.sample[lane].i
              ) != expect_pair.value[lane][0] || $signed(
                  product_out.sample[lane].q
              ) != expect_pair.value[lane][1])
            fail($sformatf(
                 "product: pair %0d lane %0d got (%0d, %0d), expected (%0d, %0d)",
                 product_pairs,
                 lane,
                 $signed(
                     product_out.sample[lane].i
                 ),
                 $signed(
                     product_out.sample[lane].q
                 ),
                 expect_pair.value[lane][0],
                 expect_pair.value[lane][1]
                 ));
        end
      end
    end
  end

  // ==========================================================================
  // Spectrum build
  // ==========================================================================

  function automatic int clamp127(input longint value);
    return (value > 127) ? 127 : (value < -127) ? -127 : int'(value);
  endfunction

  function automatic int bit_length(input int value);
    int length;
    length = 0;
    while (value > 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  task automatic build_case(input int size_log2, input int slot, input int amplitude,
                            input int exponent_1, input int exponent_2, input bit saturate);
    int          points;
    int          largest;
    int          exponent_c;
    int          shift;
    int          expect_code   [][2];
    logic [63:0] expected_word;
    points = 1 << size_log2;
    largest = 0;
    expect_code = new[points];
    cache_begin(slot, size_log2);
    cache_query(slot, size_log2);
    @(negedge clk);
    build_start = 1'b1;
    @(negedge clk);
    build_start = 1'b0;
    repeat (random_range(0, 3)) @(negedge clk);
    // First frame: exponent only
    for (int t = 0; t < points / 2; t++) begin
      build_in.valid     = 1'b1;
      build_in.first     = (t == 0);
      build_in.last      = (t == points / 2 - 1);
      build_in.train     = 1'b1;
      build_in.size_log2 = ACQ_SIZE_W'(size_log2);
      build_in.exponent  = 8'(exponent_1);
      build_in.saturated = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        int x_i;
        int x_q;
        x_i = random_range(-amplitude, amplitude);
        x_q = random_range(-amplitude, amplitude);
        if (t == points / 4 && lane == 1) x_q = -amplitude;
        build_in.sample[lane].i = ACQ_DATA_W'(x_i);
        build_in.sample[lane].q = ACQ_DATA_W'(x_q);
        if ((x_i < 0 ? -x_i : x_i) > largest) largest = (x_i < 0 ? -x_i : x_i);
        if ((x_q < 0 ? -x_q : x_q) > largest) largest = (x_q < 0 ? -x_q : x_q);
      end
      @(negedge clk);
    end
    exponent_c = exponent_1 + ((bit_length(largest) > 7) ? bit_length(largest) - 7 : 0) -
        REPLICA_EXPONENT;
    shift = exponent_c + REPLICA_EXPONENT - exponent_2;
    // Second frame, stored
    for (int t = 0; t < points / 2; t++) begin
      build_in.valid     = 1'b1;
      build_in.first     = (t == 0);
      build_in.last      = (t == points / 2 - 1);
      build_in.train     = 1'b0;
      build_in.exponent  = 8'(exponent_2);
      build_in.saturated = (t == points / 2 - 1) && saturate;
      for (int lane = 0; lane < 2; lane++) begin
        int x[2];
        x[0] = random_range(-32767, 32767);
        x[1] = random_range(-32767, 32767);
        if (t == 1) begin
          x[0] = 32767;
          x[1] = -32767;
        end
        build_in.sample[lane].i = ACQ_DATA_W'(x[0]);
        build_in.sample[lane].q = ACQ_DATA_W'(x[1]);
        for (int part = 0; part < 2; part++) begin
          longint value;
          value = x[part];
          if (shift > 0) value = (value + (longint'(1) << (shift - 1))) >>> shift;
          else value = value <<< (-shift);
          expect_code[2*t+lane][part] = clamp127(value);
        end
      end
      @(negedge clk);
    end
    build_in.valid = 1'b0;
    // The build finishes its own slot
    wait (build_done === 1'b1);
    checks++;
    if (build_done_exponent !== 8'(exponent_c))
      fail($sformatf("build: exponent %0d, expected %0d", build_done_exponent, exponent_c));
    if (build_saturated !== saturate) fail("build: saturation flag");
    @(negedge clk);
    ref_slot_valid[slot]    = 1;
    ref_slot_size[slot]     = size_log2;
    ref_slot_exponent[slot] = exponent_c;
    cache_query(slot, size_log2);
    // Read the slot back
    for (int word = 0; word < points / 4; word++) begin
      @(negedge clk);
      tb_read_enable  = 1'b1;
      tb_read_address = WORD_ADDR_W'((slot << size_log2) / 4 + word);
      @(negedge clk);
      tb_read_enable = 1'b0;
      @(negedge clk);
      for (int point = 0; point < 4; point++) begin
        expected_word[16*point+:16] = {
          8'(expect_code[4*word+point][1]), 8'(expect_code[4*word+point][0])
        };
      end
      checks++;
      if (cache_read_data !== expected_word)
        fail($sformatf(
             "build: slot %0d word %0d is %h, expected %h (shift %0d)",
             slot,
             word,
             cache_read_data,
             expected_word,
             shift
             ));
      ref_cache[(slot<<size_log2)/4+word] = expected_word;
    end
  endtask

  task automatic build_test();
    build_case(10, 2, 20000, 14, 12, 0);  // shift > 0
    build_case(10, 3, 100, 13, 13, 1);  // shift 0, small spectrum
    build_case(11, 1, 30000, 12, 25, 0);  // shift < 0
    build_case(10, 0, 0, 12, 2, 0);  // empty first frame
    build_case(10, 5, 1000, 12, 50, 0);  // large left shift
    build_case(10, 6, 32767, 20, 0, 0);  // shift past the data width
    for (int round = 0; round < 3; round++) begin
      build_case(random_range(10, 11), random_range(0, 15), random_range(1, 32767), random_range(
                 12, 30), random_range(0, 30), 1'($urandom_range(0, 1)));
    end
  endtask

  // ==========================================================================
  // Accumulation and peaks
  // ==========================================================================

  typedef struct packed {
    logic [BIN_W-1:0]  bin;
    logic [CELL_W-1:0] code_phase;
    logic [31:0]       peak;
    logic [31:0]       second_peak;
    logic [31:0]       noise_floor;
    logic [7:0]        exponent;
    logic              saturated;
  } result_t;

  result_t         bin_expected       [         $];
  result_t         summary_expected   [         $];
  int              bins_seen = 0;
  int              summaries_seen = 0;
  int              ties_planted = 0;
  int              wraps_planted = 0;
  int              saturated_bins = 0;
  int              ready_percent = 60;

  longint unsigned cells              [POINTS_MAX];
  int              cell_exponent;
  bit              bin_saturated;

  function automatic longint unsigned shift_down(input longint unsigned value, input int amount);
    return (amount >= 32) ? 0 : (value >> amount);
  endfunction

  // Values of a finished bin
  function automatic result_t bin_values(input int bin, input int size_log2, input int window);
    result_t         result;
    int              points;
    longint unsigned peak;
    int              peak_cell;
    longint unsigned second;
    longint unsigned total;
    points = 1 << size_log2;
    peak = 0;
    peak_cell = 0;
    second = 0;
    total = 0;
    for (int c = 0; c < points; c++) begin
      if (cells[c] > peak || c == 0) begin
        peak = cells[c];
        peak_cell = c;
      end
    end
    for (int c = 0; c < points; c++) begin
      int up;
      int down;
      int distance;
      up = (c - peak_cell + points) % points;
      down = (peak_cell - c + points) % points;
      distance = (up < down) ? up : down;
      if (distance > window) begin
        if (cells[c] > second) second = cells[c];
        total += cells[c];
      end else begin
        total += cells[(c+points/2)%points];
      end
    end
    total              = total >> size_log2;
    result.bin         = BIN_W'(bin);
    result.code_phase  = CELL_W'(peak_cell);
    result.peak        = 32'(peak);
    result.second_peak = 32'(second);
    result.noise_floor = (total > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(total);
    result.exponent    = 8'(cell_exponent);
    result.saturated   = bin_saturated;
    return result;
  endfunction

  function automatic bit beats(input result_t challenger, input result_t holder);
    logic [127:0] left;
    logic [127:0] right;
    left  = 128'(challenger.peak) << challenger.exponent;
    right = 128'(holder.peak) << holder.exponent;
    return left > right;
  endfunction

  // One search job at the accumulator: a training frame, then bins x blocks
  task automatic accum_job(input int size_log2, input int blocks, input int bin_total,
                           input int window, input int amplitude, input int exponent_span,
                           input int gap_percent, input bit abort);
    int      points;
    result_t best;
    bit      any_saturated;
    int      abort_frame;
    int      peak_cells     [$];
    int      peak_amplitude;
    points = 1 << size_log2;
    any_saturated = 0;
    abort_frame = abort ? random_range(2, bin_total * blocks - 1) : -2;
    peak_amplitude = amplitude;

    @(negedge clk);
    accum_size_log2 = ACQ_SIZE_W'(size_log2);
    accum_blocks    = BLOCK_W'(blocks);
    accum_bins      = BIN_W'(bin_total);
    accum_window    = 14'(window);
    accum_start     = 1'b1;
    @(negedge clk);
    accum_start = 1'b0;

    for (int frame = -1; frame < bin_total * blocks; frame++) begin
      int bin;
      int block;
      int exponent_o;
      int power_exponent;
      bit frame_saturated;
      int align_old;
      int align_new;
      bin = (frame < 0) ? 0 : frame / blocks;
      block = (frame < 0) ? 0 : frame % blocks;
      exponent_o = random_range(0, exponent_span);
      power_exponent = 2 * exponent_o;
      frame_saturated = ($urandom_range(0, 19) == 0);

      // Planted peaks, the same in every block of the bin
      if (block == 0) begin
        int style;
        style = (frame < 0) ? 0 : random_range(0, 4);
        peak_cells.delete();
        peak_amplitude = random_range(amplitude, 32767);
        case (style)
          1: begin
            int first_cell;
            first_cell = random_range(0, points - 2);
            peak_cells.push_back(first_cell);
            peak_cells.push_back(first_cell + 1);
            ties_planted++;
          end
          2: begin
            int first_cell;
            first_cell = random_range(0, points / 2);
            peak_cells.push_back(first_cell + random_range(2, points / 2 - 1));
            peak_cells.push_back(first_cell);
            ties_planted++;
          end
          3: begin
            peak_cells.push_back(random_range(0, 2));
            peak_cells.push_back(points - 1 - random_range(0, 2));
            wraps_planted++;
          end
          4: peak_cells.push_back(random_range(0, points - 1));
          default: ;
        endcase
      end

      if (frame >= 0) begin
        if (block == 0) begin
          cell_exponent = power_exponent;
          bin_saturated = 0;
          align_old = 0;
          align_new = 0;
        end else begin
          int larger;
          larger = (power_exponent > cell_exponent) ? power_exponent : cell_exponent;
          align_old = larger - cell_exponent;
          align_new = larger - power_exponent;
          cell_exponent = larger;
        end
        if (frame_saturated) bin_saturated = 1;
      end

      for (int t = 0; t < points / 2; t++) begin
        @(negedge clk);
        inverse_out.valid     = 1'b1;
        inverse_out.first     = (t == 0);
        inverse_out.last      = (t == points / 2 - 1);
        inverse_out.train     = (frame < 0);
        inverse_out.size_log2 = ACQ_SIZE_W'(size_log2);
        inverse_out.exponent  = 8'(exponent_o);
        inverse_out.saturated = (t == points / 2 - 1) ? frame_saturated : 1'($urandom_range(0, 1));
        for (int lane = 0; lane < 2; lane++) begin
          int c;
          int y_i;
          int y_q;
          longint unsigned power;
          longint unsigned sum;
          c   = 2 * t + lane;
          y_i = random_range(-amplitude, amplitude);
          y_q = random_range(-amplitude, amplitude);
          foreach (peak_cells[index]) begin
            if (peak_cells[index] == c) begin
              y_i = peak_amplitude;
              y_q = -peak_amplitude;
            end
          end
          inverse_out.sample[lane].i = ACQ_DATA_W'(y_i);
          inverse_out.sample[lane].q = ACQ_DATA_W'(y_q);
          power = longint'(y_i * y_i) + longint'(y_q * y_q);
          if (frame >= 0) begin
            if (block == 0) begin
              sum = power;
            end else begin
              sum = shift_down(cells[c], align_old) + shift_down(power, align_new);
            end
            if (sum > 64'hFFFF_FFFF) begin
              sum = 64'hFFFF_FFFF;
              bin_saturated = 1;
            end
            cells[c] = sum;
          end
        end
        if (frame == abort_frame && t == points / 4) begin
          @(negedge clk);
          inverse_out.valid = 1'b0;
          break;
        end
      end

      if (frame == abort_frame) begin
        // Abort: drop what the job owes, then nothing more may come
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
        bin_expected.delete();
        summary_expected.delete();
        repeat (20) @(negedge clk);
        return;
      end

      if (frame >= 0 && block == blocks - 1) begin
        result_t result;
        result = bin_values(bin, size_log2, window);
        bin_expected.push_back(result);
        if (result.saturated) begin
          any_saturated = 1;
          saturated_bins++;
        end
        if (bin == 0 || beats(result, best)) best = result;
      end

      // Optional gap between frames
      if ($urandom_range(0, 99) < gap_percent) begin
        @(negedge clk);
        inverse_out.valid = 1'b0;
        repeat (random_range(0, 3)) @(negedge clk);
      end
    end
    @(negedge clk);
    inverse_out.valid = 1'b0;
    best.saturated = any_saturated;
    summary_expected.push_back(best);

    // The job ends with its summary
    while (summary_expected.size() != 0 || bin_expected.size() != 0) @(posedge clk);
    repeat (5) @(posedge clk);
  endtask

  always @(negedge clk) begin
    bin_ready     <= ($urandom_range(0, 99) < ready_percent);
    summary_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  function automatic void compare_result(input string what, input acq_bin_result_t got,
                                         input result_t expected);
    checks++;
    if (got.bin !== expected.bin || got.code_phase !== expected.code_phase ||
        got.peak !== expected.peak || got.second_peak !== expected.second_peak ||
        got.noise_floor !== expected.noise_floor || got.exponent !== expected.exponent ||
        got.saturated !== expected.saturated)
      fail($sformatf(
           "%s: got %0d %0d %0d %0d %0d %0d %0b, expected %0d %0d %0d %0d %0d %0d %0b",
           what,
           got.bin,
           got.code_phase,
           got.peak,
           got.second_peak,
           got.noise_floor,
           got.exponent,
           got.saturated,
           expected.bin,
           expected.code_phase,
           expected.peak,
           expected.second_peak,
           expected.noise_floor,
           expected.exponent,
           expected.saturated
           ));
  endfunction

  always @(posedge clk) begin
    if (rst_n && bin_valid && bin_ready) begin
      bins_seen++;
      if (bin_expected.size() == 0) fail("bin result without a bin");
      else compare_result("bin", bin_result, bin_expected.pop_front());
    end
    if (rst_n && summary_valid && summary_ready) begin
      summaries_seen++;
      if (summary_expected.size() == 0) fail("summary without a job");
      else compare_result("summary", summary, summary_expected.pop_front());
    end
  end

  task automatic accum_test();
    int size_log2_max;
    size_log2_max = $clog2(FFT_MAX_POINTS);
    accum_job(10, 1, 5, 3, 200, 4, 0, 0);  // back-to-back scans
    accum_job(10, 3, 4, 20, 3000, 12, 30, 0);  // alignment, gaps
    accum_job(10, 15, 2, 7, 32767, 2, 0, 0);  // saturation
    accum_job(11, 2, 3, 1024, 500, 20, 0, 0);  // no cell far from the peak
    accum_job(10, 2, 3, 300, 1000, 40, 0, 0);  // wide window, shifts past 32
    accum_job(10, 1, 1, 0, 100, 3, 0, 0);  // one bin, zero window
    for (int round = 0; round < 3; round++) begin
      accum_job(random_range(10, 11), random_range(1, 4), random_range(1, 4), random_range(0, 40),
                random_range(1, 32767), random_range(0, 30), 20, 0);
    end
    accum_job(size_log2_max, 2, 2, 5, 2000, 6, 0, 0);
  endtask

  task automatic abort_test();
    accum_job(10, 2, 4, 5, 1000, 6, 0, 1);
    accum_job(10, 1, 3, 5, 1000, 6, 0, 0);
    accum_job(10, 3, 3, 5, 1000, 6, 0, 1);
    accum_job(10, 2, 2, 9, 1000, 6, 0, 0);
  endtask

  // ==========================================================================
  // Replica
  // ==========================================================================

  localparam int CODEMEM_LATENCY_MAX = 24;

  logic [127:0] codemem_words      [CODEMEM_WORDS];
  logic         codemem_ready_q;
  int           codemem_due        [            $];
  int           codemem_address_due[            $];

  assign codemem.req_ready = codemem_ready_q;

  always @(posedge clk) begin
    codemem_ready_q   <= ($urandom_range(0, 99) < 70);
    codemem.rsp_valid <= 1'b0;
    if (codemem.req_valid && codemem.req_ready) begin
      codemem_due.push_back(int'(cycle) + random_range(2, CODEMEM_LATENCY_MAX));
      codemem_address_due.push_back(int'(codemem.req_addr));
    end
    if (codemem_due.size() != 0 && codemem_due[0] <= int'(cycle)) begin
      void'(codemem_due.pop_front());
      codemem.rsp_valid <= 1'b1;
      codemem.rsp_rdata <= codemem_words[codemem_address_due.pop_front()];
    end
  end

  typedef struct {
    int   value[2];
    logic train;
  } replica_pair_t;

  int            replica_pairs = 0;
  replica_pair_t replica_expected  [             $];

  // Code spectrum from the model's forward transform and the store rule
  int            code_in_i         [KGA_POINTS_MAX];
  int            code_in_q         [KGA_POINTS_MAX];
  int            code_out_i        [KGA_POINTS_MAX];
  int            code_out_q        [KGA_POINTS_MAX];

  function automatic void code_spectrum(input int size_log2, ref int code[][2],
                                        output int exponent_c, output bit saturated);
    int points;
    int shifts[8];
    int saturated_1;
    int saturated_2;
    int exponent_1;
    int exponent_2;
    int largest;
    int stored;
    int shift;
    points = 1 << size_log2;
    foreach (code_in_q[n]) code_in_q[n] = 0;
    kgm_acq_fft_clear(0);
    exponent_1 = kgm_acq_fft(0, size_log2, 1, 0, code_in_i, code_in_q, code_out_i, code_out_q,
                             saturated_1, shifts);
    largest = 0;
    for (int k = 0; k < points; k++) begin
      int magnitude_i;
      int magnitude_q;
      magnitude_i = (code_out_i[k] < 0) ? -code_out_i[k] : code_out_i[k];
      magnitude_q = (code_out_q[k] < 0) ? -code_out_q[k] : code_out_q[k];
      if (magnitude_i > largest) largest = magnitude_i;
      if (magnitude_q > largest) largest = magnitude_q;
    end
    stored = exponent_1 + ((bit_length(largest) > 7) ? bit_length(largest) - 7 : 0);

    exponent_2 = kgm_acq_fft(0, size_log2, 0, 0, code_in_i, code_in_q, code_out_i, code_out_q,
                             saturated_2, shifts);
    shift = stored - exponent_2;
    code = new[points];
    for (int k = 0; k < points; k++) begin
      for (int part = 0; part < 2; part++) begin
        longint value;
        value = (part == 0) ? code_out_i[k] : code_out_q[k];
        if (shift > 0) value = (value + (longint'(1) << (shift - 1))) >>> shift;
        else value = value <<< (-shift);
        code[k][part] = clamp127(value);
      end
    end
    exponent_c = stored - REPLICA_EXPONENT;
    saturated  = (saturated_1 != 0) || (saturated_2 != 0);
  endfunction

  function automatic int reverse_bits(input int value, input int width);
    int result;
    result = 0;
    for (int position = 0; position < width; position++) begin
      if (value[position]) result |= 1 << (width - 1 - position);
    end
    return result;
  endfunction

  // With build set, the replica also runs through the forward transform into
  // the spectrum build of slot, and the slot is compared with the model.
  // LFSR codes are then a Gold code of 1,023 chips from two 10-stage
  // registers, so the spectrum is that of a real ranging code.
  task automatic replica_case(input bit memory, input int modulation, input int size_log2,
                              input int length, input int periods, input bit build = 0,
                              input int slot = 0);
    int            points;
    int            chips     [];
    logic   [13:0] register1;
    logic   [13:0] register2;
    logic   [13:0] feedback1;
    logic   [13:0] output1;
    logic   [13:0] feedback2;
    logic   [13:0] output2;
    logic   [13:0] init1;
    logic   [13:0] init2;
    int            base;
    longint        span;
    points    = 1 << size_log2;
    feedback1 = 14'($urandom());
    output1   = 14'($urandom());
    feedback2 = 14'($urandom());
    output2   = 14'($urandom());
    init1     = 14'($urandom());
    init2     = 14'($urandom());
    if (build && !memory) begin
      feedback1 = 14'h0204;
      output1   = 14'h0200;
      feedback2 = 14'h03A6;
      output2   = 14'h0022;
      init1     = 14'h03FF;
      init2     = 14'h03FF;
    end
    base      = int'($urandom_range(0, (1 << 19) - 1));
    span      = longint'(length) * periods;
    chips     = new[length];
    register1 = init1;
    register2 = init2;
    for (int j = 0; j < length; j++) begin
      if (memory) begin
        int address;
        address  = (base + j) % (1 << 19);
        chips[j] = codemem_words[address/128][address%128];
      end else begin
        chips[j]  = (^(register1 & output1)) ^ (^(register2 & output2));
        register1 = {register1[12:0], ^(register1 & feedback1)};
        register2 = {register2[12:0], ^(register2 & feedback2)};
      end
    end
    @(negedge clk);
    replica_code[0]   = 32'({modulation[1:0], 2'b00, memory, 2'b00});
    replica_code[1]   = {8'd0, 8'(periods), 2'b00, 14'(length)};
    replica_code[2]   = {2'b00, output1, 2'b00, feedback1};
    replica_code[3]   = 32'(init1);
    replica_code[4]   = {2'b00, output2, 2'b00, feedback2};
    replica_code[5]   = 32'(init2);
    replica_code[6]   = 32'(base);
    replica_size_log2 = ACQ_SIZE_W'(size_log2);
    repeat (4) @(negedge clk);
    checks++;
    if (replica_fits !== (span <= points / 2 && modulation != 3))
      fail($sformatf("replica: fits %0b for M L %0d at N %0d", replica_fits, span, points));
    if (span > points / 2 || modulation == 3) return;
    for (int frame = 0; frame < 2; frame++) begin
      for (int n = 0; n < points; n += 2) begin
        replica_pair_t expect_pair;
        for (int lane = 0; lane < 2; lane++) begin
          longint position;
          int chip;
          longint residue;
          longint fraction;
          int sc1;
          int sc6;
          int shape;
          position = longint'(n + lane) * span;
          chip = int'((position / points) % length);
          residue = position % points;
          fraction = residue << (32 - size_log2);
          sc1 = (fraction < (longint'(1) << 31)) ? 1 : -1;
          sc6 = (((12 * fraction) >> 32) % 2 == 0) ? 1 : -1;
          shape = (modulation == 0) ? 1 : (modulation == 1) ? sc1 : 3 * sc1 - sc6;
          expect_pair.value[lane] = (chips[chip] ? -shape : shape) * REPLICA_SCALE;
          code_in_i[n+lane] = expect_pair.value[lane];
        end
        expect_pair.train = (frame == 0);
        replica_expected.push_back(expect_pair);
      end
    end

    // A frame of a new size may enter the transform only while it is idle
    if (build) cache_begin(slot, size_log2);
    while (!forward_idle) @(posedge clk);
    @(negedge clk);
    code_chain    = build;
    replica_start = 1'b1;
    build_start   = build;
    @(negedge clk);
    replica_start = 1'b0;
    build_start   = 1'b0;
    while (replica_expected.size() != 0) @(posedge clk);
    while (replica_busy) @(posedge clk);
    if (build) code_build_check(slot, size_log2);
    code_chain = 1'b0;
  endtask

  task automatic code_build_check(input int slot, input int size_log2);
    int          points;
    int          code          [][2];
    int          exponent_c;
    bit          saturated;
    int          largest;
    int          nonzero;
    logic [63:0] expected_word;
    points = 1 << size_log2;
    code_spectrum(size_log2, code, exponent_c, saturated);
    wait (build_done === 1'b1);
    checks++;
    if (build_done_exponent !== 8'(exponent_c))
      fail($sformatf("code build: exponent %0d, expected %0d", build_done_exponent, exponent_c));
    if (build_saturated !== saturated) fail("code build: saturation flag");
    @(negedge clk);
    ref_slot_valid[slot]    = 1;
    ref_slot_size[slot]     = size_log2;
    ref_slot_exponent[slot] = exponent_c;
    cache_query(slot, size_log2);

    // Word w holds cycles 2w and 2w + 1 of the bit-reversed output
    largest = 0;
    nonzero = 0;
    for (int word = 0; word < points / 4; word++) begin
      @(negedge clk);
      tb_read_enable  = 1'b1;
      tb_read_address = WORD_ADDR_W'((slot << size_log2) / 4 + word);
      @(negedge clk);
      tb_read_enable = 1'b0;
      @(negedge clk);
      for (int point = 0; point < 4; point++) begin
        int k;
        k = reverse_bits(2 * word + point / 2, size_log2 - 1) + (point % 2) * (points / 2);
        expected_word[16*point+:16] = {8'(code[k][1]), 8'(code[k][0])};
        for (int part = 0; part < 2; part++) begin
          int magnitude;
          magnitude = (code[k][part] < 0) ? -code[k][part] : code[k][part];
          if (magnitude > largest) largest = magnitude;
          if (magnitude != 0) nonzero++;
        end
      end
      checks++;
      if (cache_read_data !== expected_word)
        fail($sformatf(
             "code build: slot %0d word %0d is %h, expected %h",
             slot,
             word,
             cache_read_data,
             expected_word
             ));
      ref_cache[(slot<<size_log2)/4+word] = expected_word;
    end
    checks++;
    if (nonzero == 0) fail($sformatf("code build: the spectrum of slot %0d is zero", slot));
    $display(
        "tb_acq_search: code build of %0d points, slot exponent %0d, largest %0d, %0d of %0d components nonzero",
        points, exponent_c, largest, nonzero, 2 * points);
  endtask

  always @(posedge clk) begin
    if (rst_n && replica_out.valid) begin
      replica_pairs++;
      if (replica_expected.size() == 0) begin
        fail("replica: output without a job");
      end else begin
        replica_pair_t expect_pair;
        expect_pair = replica_expected.pop_front();
        checks++;
        if (replica_out.train !== expect_pair.train) fail("replica: training flag");
        for (int lane = 0; lane < 2; lane++) begin
          if ($signed(
                  replica_out.sample[lane].i
              ) != expect_pair.value[lane] || replica_out.sample[lane].q != 0)
            fail($sformatf(
                 "replica: pair %0d lane %0d is %0d, expected %0d",
                 replica_pairs,
                 lane,
                 $signed(
                     replica_out.sample[lane].i
                 ),
                 expect_pair.value[lane]
                 ));
        end
      end
    end
  end

  task automatic replica_test();
    foreach (codemem_words[word])
      codemem_words[word] = {$urandom(), $urandom(), $urandom(), $urandom()};
    replica_case(0, 0, 10, 511, 1);
    replica_case(0, 1, 11, 1023, 1);
    replica_case(0, 2, 12, 1023, 2);
    replica_case(1, 0, 10, 300, 1);
    replica_case(1, 2, 12, 1000, 2);
    replica_case(1, 1, 10, 100, 5);
    replica_case(1, 0, 10, 60, 8);
    replica_case(0, 0, 10, 513, 1);  // too long
    replica_case(0, 3, 10, 100, 1);  // refused modulation
    for (int round = 0; round < 3; round++) begin
      int size_log2;
      int length;
      int periods;
      size_log2 = random_range(10, 12);
      length = random_range(1, (1 << size_log2) / 2);
      periods = random_range(1, ((1 << size_log2) / 2) / length);
      if (periods > 255) periods = 255;
      replica_case(1'($urandom_range(0, 1)), random_range(0, 2), size_log2, length, periods);
    end
  endtask

  task automatic code_test();
    int size_log2_max;
    size_log2_max = $clog2(FFT_MAX_POINTS);
    foreach (codemem_words[word])
      codemem_words[word] = {$urandom(), $urandom(), $urandom(), $urandom()};
    replica_case(0, 0, 11, 1023, 1, 1, 1);
    replica_case(0, 0, size_log2_max, 1023, 1, 1, 0);
    replica_case(1, 2, size_log2_max, (1 << size_log2_max) / 4 - 4, 1, 1, 1);
    replica_case(1, 1, 12, 2046, 1, 1, 1);
    replica_case(0, 1, 11, 1023, 1, 1, 3);
    replica_case(1, 2, 10, 100, 5, 1, 6);
    replica_case(1, 0, size_log2_max, (1 << size_log2_max) / 2, 1, 1, 0);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    idle_frame_inputs();
    doppler_frequency = '0;
    cache_slot        = '0;
    cache_size_log2   = 4'd10;
    tb_build_begin    = 1'b0;
    tb_build_end      = 1'b0;
    tb_build_exponent = '0;
    tb_read_enable    = 1'b0;
    tb_read_address   = '0;
    tb_write_enable   = 1'b0;
    tb_write_address  = '0;
    tb_write_data     = '0;
    build_start       = 1'b0;
    product_enable    = 1'b0;
    accum_start       = 1'b0;
    accum_size_log2   = 4'd10;
    accum_blocks      = 4'd1;
    accum_bins        = 6'd1;
    accum_window      = '0;
    replica_code      = '0;
    replica_size_log2 = 4'd10;
    replica_start     = 1'b0;
    foreach (ref_slot_valid[slot]) begin
      ref_slot_valid[slot]    = 0;
      ref_slot_size[slot]     = 10;
      ref_slot_exponent[slot] = 0;
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    case (mode)
      "doppler":  doppler_test();
      "cache":    cache_test();
      "spectrum": spectrum_test();
      "build":    build_test();
      "accum":    accum_test();
      "abort":    abort_test();
      "replica":  replica_test();
      "code":     code_test();
      default:    fail($sformatf("unknown mode %s", mode));
    endcase

    repeat (50) @(posedge clk);
    if (doppler_expected.size() != 0) fail("Doppler: pairs never came out");
    if (product_expected.size() != 0) fail("product: pairs never came out");
    if (bin_expected.size() != 0 || summary_expected.size() != 0) fail("results never came out");
    if (replica_expected.size() != 0) fail("replica: pairs never came out");

    $display("tb_acq_search: mode %s seed %0d: %0d checks", mode, seed, checks);
    $display("tb_acq_search: %0d Doppler pairs, %0d product pairs, %0d replica pairs",
             doppler_pairs, product_pairs, replica_pairs);
    $display("tb_acq_search: %0d bins, %0d summaries, %0d ties, %0d wraps, %0d saturated bins",
             bins_seen, summaries_seen, ties_planted, wraps_planted, saturated_bins);
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_acq_search");
    end else begin
      $display("FAIL tb_acq_search: %0d errors, %0d checks", errors, checks);
      $fatal(1, "tb_acq_search failed");
    end
    $finish;
  end

endmodule

