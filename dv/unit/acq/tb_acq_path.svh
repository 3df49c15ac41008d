// ============================================================================
// tb_acq_path.svh : search-path stand-in and frame checker
// ============================================================================

// Expected snapshot contents, kept by the tests
logic [7:0] snap_image[SNAPSHOT_SAMPLES];

// ============================================================================
// Slot check
// ============================================================================

bit refuse_slot = 1'b0;
int check_timer = 0;
int slot_checks = 0;

always @(posedge clk) begin
  slot_check_done <= 1'b0;
  slot_refused    <= 1'b0;
  if (!rst_n) begin
    check_timer = 0;
  end else begin
    if (slot_check) begin
      check_timer = 1 + ($urandom % 5);
      slot_checks++;
    end else if (check_timer > 0) begin
      check_timer--;
      if (check_timer == 0) begin
        slot_check_done <= 1'b1;
        slot_refused    <= refuse_slot;
      end
    end
  end
end

// ============================================================================
// Frame checker
// ============================================================================

typedef struct {
  longint          due;
  acq_bin_result_t value;
} pending_t;

bit              path_active = 1'b0;
int              path_n;
int              path_blocks;
int              path_bins;
int              frame_index;
int              frame_cycle;
longint          stream_first_cycle;
longint          stream_last_cycle;
bit              stream_started;
bit              stream_ended;
int              frames_seen;
pending_t        pending              [$];
acq_bin_result_t bins_out             [$];
bit              summary_due = 1'b0;
bit              any_saturated;
acq_bin_result_t summary_value;
longint          cleared_cycle = -10;
int              saturate_percent = 0;

function automatic acq_bin_result_t random_result(input int bin);
  acq_bin_result_t value;
  value.bin         = 6'(bin);
  value.code_phase  = 14'($urandom % path_n);
  value.peak        = $urandom;
  value.second_peak = $urandom;
  value.noise_floor = $urandom;
  value.exponent    = 8'($urandom);
  value.saturated   = ($urandom % 100) < saturate_percent;
  return value;
endfunction

always @(posedge clk) begin
  if (!rst_n || path_clear) begin
    path_active = 1'b0;
    pending     = {};
    summary_due = 1'b0;
    bin_valid     <= 1'b0;
    summary_valid <= 1'b0;
    if (path_clear) cleared_cycle = cycle;
  end else begin
    if (search_start) begin
      path_active    = 1'b1;
      path_n         = 1 << job.size_log2;
      path_blocks    = job.blocks;
      path_bins      = job.doppler_bins;
      frame_index    = 0;
      frame_cycle    = 0;
      stream_started = 1'b0;
      stream_ended   = 1'b0;
      frames_seen    = 0;
      any_saturated  = 1'b0;
      bins_out       = {};
    end

    if (frames.valid && cycle > cleared_cycle + 1 && !path_active) begin
      fail("frame cycle with no search running");
    end

    if (path_active && stream_started && !stream_ended && !frames.valid && !path_draining) begin
      fail($sformatf("gap in the frame stream at frame %0d cycle %0d", frame_index, frame_cycle));
    end

    if (path_active && frames.valid) begin
      bit train;
      int bin;
      int block;
      logic [7:0] tag;
      train = frame_index == 0;
      bin   = train ? 0 : (frame_index - 1) / path_blocks;
      block = train ? 0 : (frame_index - 1) % path_blocks;
      tag   = train ? 8'd0 : {block == path_blocks - 1, block == 0, 6'(bin)};
      if (stream_ended) fail("frame cycle after the last frame");
      if (!stream_started) begin
        stream_started     = 1'b1;
        stream_first_cycle = cycle;
      end
      if (frames.first !== (frame_cycle == 0)) fail("first flag");
      if (frames.last !== (frame_cycle == path_n / 2 - 1)) fail("last flag");
      if (frames.train !== train) fail("train flag");
      if (frames.tag !== tag) fail($sformatf("tag %02h, expected %02h", frames.tag, tag));
      if (frames.size_log2 !== 4'($clog2(path_n))) fail("size_log2");
      if (frames.exponent !== '0 || frames.saturated !== 1'b0) fail("exponent or saturated");
      if (doppler !== doppler_list[bin]) fail("Doppler word");
      for (int element = 0; element < 2; element++) begin
        logic [7:0] byte_value;
        acq_cplx_t expected;
        byte_value = snap_image[block*path_n+2*frame_cycle+element];
        expected.i = 16'(signed_nibble(byte_value[3:0]));
        expected.q = 16'(signed_nibble(byte_value[7:4]));
        if (frames.sample[element] !== expected) begin
          fail($sformatf(
               "frame %0d cycle %0d sample %0d: %08h, expected %08h",
               frame_index,
               frame_cycle,
               element,
               frames.sample[element],
               expected
               ));
        end
      end
      if (frame_cycle == path_n / 2 - 1) begin
        if (!train && block == path_blocks - 1) begin
          pending_t item;
          item.due   = cycle + PATH_LATENCY;
          item.value = random_result(bin);
          pending.push_back(item);
        end
        frame_cycle = 0;
        frame_index++;
        frames_seen++;
        if (frame_index == 1 + path_bins * path_blocks) begin
          stream_ended      = 1'b1;
          stream_last_cycle = cycle;
        end
      end else begin
        frame_cycle++;
      end
    end

    // Results
    if (bin_valid && bin_ready) begin
      bins_out.push_back(bin_result);
      any_saturated = any_saturated || bin_result.saturated;
      void'(pending.pop_front());
      bin_valid <= 1'b0;
      if (pending.size() == 0 && stream_ended) begin
        summary_due = 1'b1;
      end
    end else if (!bin_valid && pending.size() > 0 && pending[0].due <= cycle) begin
      bin_valid  <= 1'b1;
      bin_result <= pending[0].value;
    end

    if (summary_valid && summary_ready) begin
      summary_valid <= 1'b0;
      path_active = 1'b0;
    end else if (summary_due && !summary_valid) begin
      summary_due = 1'b0;
      summary_value = random_result($urandom % path_bins);
      summary_value.saturated = any_saturated;
      summary_valid <= 1'b1;
      summary       <= summary_value;
    end
  end
end

// ============================================================================
// Spectrum build stand-in
// ============================================================================

longint build_due = -1;
bit     build_flag;

// The stand-in path is busy while a build runs and, with hold_for_frames
// set, from the first sample of a search frame until PATH_LATENCY cycles
// after its last, as the transforms are
bit     hold_for_frames = 1'b0;
longint frames_busy_until = -1;

always @(posedge clk) begin
  if (!rst_n) frames_busy_until = -1;
  else if (frames.valid) frames_busy_until = cycle + PATH_LATENCY;
end

assign path_idle = build_due < 0 && !(hold_for_frames && cycle <= frames_busy_until);

always @(posedge clk) begin
  build_done      <= 1'b0;
  build_saturated <= 1'b0;
  if (!rst_n || path_clear) begin
    build_due = -1;
  end else begin
    if (build_start) begin
      build_due  = cycle + (1 << job.size_log2) + PATH_LATENCY;
      build_flag = ($urandom % 100) < saturate_percent;
    end else if (build_due >= 0 && cycle >= build_due) begin
      build_due = -1;
      build_done      <= 1'b1;
      build_saturated <= build_flag;
    end
  end
end
