// ============================================================================
// kg_replica_source.sv : chip source of one code component
// ============================================================================

module kg_replica_source
  import kg_pkg::*;
  import kg_corr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                               memory,
    input logic      [     CODE_LENGTH_W-1:0] length,
    input logic      [                   7:0] secondary_length,
    input lfsr_cfg_t                          lfsr1,
    input lfsr_cfg_t                          lfsr2,
    input logic      [CODEMEM_BIT_ADDR_W-1:0] base,
    input logic      [         CODEMEM_W-1:0] secondary_word,

    input logic                                 load,
    input logic             [CODE_LENGTH_W-1:0] start_chip,
    input component_state_t                     load_state,

    output logic [        3:0]                  head_value,
    output logic [        3:0][SECONDARY_W-1:0] head_secondary,
    output logic [CHIPS_W-1:0]                  head_available,
    output logic                                head_four,
    input  logic [ SHIFTS-1:0]                  head_take,

    input  logic             [SHIFTS-1:0] tail_advance,
    output component_state_t              tail_state,

    output logic                      fetch_valid,
    input  logic                      fetch_ready,
    output logic [CODEMEM_ADDR_W-1:0] fetch_addr,
    input  logic                      fetch_rsp_valid,
    input  logic [     CODEMEM_W-1:0] fetch_rsp_data
);

  localparam int STEPS = 4;
  localparam int QUEUE = CHIP_QUEUE;
  localparam int QUEUE_COUNT_W = CHIPS_W;
  localparam int UNLOAD = 8;
  localparam int SEGMENTS = 2;
  localparam int CHIP_SUM_W = CODE_LENGTH_W + 1;
  localparam int WORD_OFFSET_W = $clog2(CODEMEM_W);
  localparam int SEGMENT_W = WORD_OFFSET_W + 1;  // 1..128 chips
  localparam int SMALL_W = $clog2(STEPS + SHIFTS - 1);
  localparam int SMALL_SUM_W = $clog2((1 << SMALL_W) + UNLOAD);

  typedef logic [CHIP_SUM_W-1:0] chip_sum_t;

  // ==========================================================================
  // Job constants
  // ==========================================================================

  chip_sum_t                     length_q;
  logic      [CODE_LENGTH_W-1:0] length_last_q;  // L - 1
  logic      [CODE_LENGTH_W-1:0] length_back_q           [STEPS-1];  // L - 2 - i
  logic                          length_three_q;
  logic      [  SECONDARY_W-1:0] secondary_last_q;
  logic                          active_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      length_q      <= CHIP_SUM_W'(length);
      length_last_q <= length - 1'b1;
      for (int back = 0; back < STEPS - 1; back++) begin
        length_back_q[back] <= length - CODE_LENGTH_W'(back + 2);
      end
      length_three_q   <= (length == CODE_LENGTH_W'(3));
      secondary_last_q <= SECONDARY_W'(secondary_length - 8'd1);
    end
  end

  function automatic logic [SECONDARY_W-1:0] secondary_step(input logic [SECONDARY_W-1:0] index,
                                                            input logic [SECONDARY_W-1:0] last);
    return (index == last) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [13:0] lfsr_step(input logic [13:0] register,
                                            input logic [13:0] feedback);
    return {register[12:0], ^(register & feedback)};
  endfunction

  // ==========================================================================
  // Chip walk
  // ==========================================================================

  // Both ends walk the same sequence. A chip whose index reaches L - 1 is
  // followed by chip 0 from the initial states, with the secondary index
  // moved on.
  typedef struct packed {
    logic [13:0]              lfsr1;
    logic [13:0]              lfsr2;
    logic [SECONDARY_W-1:0]   secondary;
    logic [CODE_LENGTH_W-1:0] to_wrap;    // chips left before chip L - 1
  } walk_t;

  walk_t head_q;
  walk_t tail_q;
  walk_t head_after[STEPS+1];
  walk_t tail_after[STEPS+1];
  logic [STEPS-1:0] head_code;

  function automatic walk_t walk_step(
      input walk_t from, input logic wrap, input logic [13:0] first_init,
      input logic [13:0] first_feedback, input logic [13:0] second_init,
      input logic [13:0] second_feedback, input logic [SECONDARY_W-1:0] last,
      input logic [CODE_LENGTH_W-1:0] length_last);
    walk_t to;
    to.lfsr1     = wrap ? first_init : lfsr_step(from.lfsr1, first_feedback);
    to.lfsr2     = wrap ? second_init : lfsr_step(from.lfsr2, second_feedback);
    to.secondary = wrap ? secondary_step(from.secondary, last) : from.secondary;
    to.to_wrap   = wrap ? length_last : from.to_wrap - 1'b1;
    return to;
  endfunction

  // Wrap tests come from the registered distance to the wrap, so the chip
  // values do not wait for an add. Only a three-chip code wraps twice in
  // four steps, at steps 0 and 3.
  function automatic logic [STEPS-1:0] wraps_from(input logic [CODE_LENGTH_W-1:0] to_wrap,
                                                  input logic three);
    logic [STEPS-1:0] wraps;
    for (int step = 0; step < STEPS; step++) begin
      wraps[step] = (to_wrap == CODE_LENGTH_W'(step)) ||
          (three && (step == STEPS - 1) && (to_wrap == '0));
    end
    return wraps;
  endfunction

  // The distance after each step is taken from the last wrap ahead of it,
  // or else from the register, so the steps do not chain a decrement each.
  function automatic logic [CODE_LENGTH_W-1:0] to_wrap_after(
      input logic [CODE_LENGTH_W-1:0] to_wrap, input logic [STEPS-1:0] wraps, input int steps,
      input logic [CODE_LENGTH_W-1:0] last, input logic [CODE_LENGTH_W-1:0] back[STEPS-1]);
    logic [CODE_LENGTH_W-1:0] distance;
    distance = to_wrap - CODE_LENGTH_W'(steps);
    for (int step = 0; step < steps; step++) begin
      if (wraps[step]) begin
        distance = (step == steps - 1) ? last : back[steps-2-step];
      end
    end
    return distance;
  endfunction

  // The secondary index after each step is picked from the index one and
  // two wraps on. Only the three-chip code wraps twice, at steps 0 and 3.
  function automatic logic [SECONDARY_W-1:0] secondary_after(
      input logic [SECONDARY_W-1:0] index, input logic [STEPS-1:0] wraps, input int steps,
      input logic [SECONDARY_W-1:0] last);
    logic [SECONDARY_W-1:0] once;
    logic [SECONDARY_W-1:0] twice;
    logic                   wrapped;
    once    = secondary_step(index, last);
    twice   = secondary_step(once, last);
    wrapped = 1'b0;
    for (int step = 0; step < steps; step++) begin
      wrapped = wrapped || wraps[step];
    end
    if ((steps == STEPS) && wraps[0] && wraps[STEPS-1]) begin
      return twice;
    end
    return wrapped ? once : index;
  endfunction

  logic  [        STEPS-1:0] head_wrap;
  logic  [        STEPS-1:0] tail_wrap;
  walk_t                     head_next;
  walk_t                     tail_next;
  logic  [CODE_LENGTH_W-1:0] load_to_wrap;

  assign head_wrap = wraps_from(head_q.to_wrap, length_three_q);
  assign tail_wrap = wraps_from(tail_q.to_wrap, length_three_q);

  always_comb begin
    head_after[0] = head_q;
    tail_after[0] = tail_q;
    for (int step = 0; step < STEPS; step++) begin
      head_code[step] = (^(head_after[step].lfsr1 & lfsr1.output_mask)) ^
          (^(head_after[step].lfsr2 & lfsr2.output_mask));
      head_after[step+1] = walk_step(
        head_after[step],
        head_wrap[step],
        lfsr1.init,
        lfsr1.feedback,
        lfsr2.init,
        lfsr2.feedback,
        secondary_last_q,
        length_last_q
      );
      tail_after[step+1] = walk_step(
        tail_after[step],
        tail_wrap[step],
        lfsr1.init,
        lfsr1.feedback,
        lfsr2.init,
        lfsr2.feedback,
        secondary_last_q,
        length_last_q
      );
      head_after[step+1].secondary =
          secondary_after(head_q.secondary, head_wrap, step + 1, secondary_last_q);
      tail_after[step+1].secondary =
          secondary_after(tail_q.secondary, tail_wrap, step + 1, secondary_last_q);
      head_after[step+1].to_wrap =
          to_wrap_after(head_q.to_wrap, head_wrap, step + 1, length_last_q, length_back_q);
      tail_after[step+1].to_wrap =
          to_wrap_after(tail_q.to_wrap, tail_wrap, step + 1, length_last_q, length_back_q);
    end
  end

  // At most four chips a cycle
  always_comb begin
    head_next = head_after[STEPS];
    tail_next = tail_after[STEPS];
    for (int step = 0; step < STEPS; step++) begin
      if (head_take[step]) head_next = head_after[step];
      if (tail_advance[step]) tail_next = tail_after[step];
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      head_q <= {load_state.lfsr1, load_state.lfsr2, load_state.secondary, load_to_wrap};
      tail_q <= {load_state.lfsr1, load_state.lfsr2, load_state.secondary, load_to_wrap};
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
    end
  end

  typedef struct packed {
    logic [CODEMEM_BIT_ADDR_W-1:0] fetch_bit;
    chip_sum_t                     period_room;
    logic [CODE_LENGTH_W-1:0]      to_wrap;
  } position_t;

  function automatic position_t position_at(input logic [CODE_LENGTH_W-1:0] chip,
                                            input logic [CODE_LENGTH_W-1:0] code_length,
                                            input logic [CODEMEM_BIT_ADDR_W-1:0] start);
    position_t position;
    position.fetch_bit   = start + CODEMEM_BIT_ADDR_W'(chip);
    position.period_room = CHIP_SUM_W'(code_length) - CHIP_SUM_W'(chip);
    position.to_wrap     = code_length - 1'b1 - chip;
    return position;
  endfunction

  // The start position is registered from the job inputs in every cycle.
  // They are held for at least a cycle before a load, and the register
  // keeps its adders apart from those of the running fetch position, which
  // waits for the late grant.
  position_t load_position;
  position_t load_position_q;

  assign load_position = position_at(start_chip, length, base);

  always_ff @(posedge clk) begin
    load_position_q <= load_position;
  end

  assign load_to_wrap = load_position_q.to_wrap;

  assign tail_state   = '{lfsr1: tail_q.lfsr1, lfsr2: tail_q.lfsr2, secondary: tail_q.secondary};

  // ==========================================================================
  // Memory fetch
  // ==========================================================================

  // Words are fetched in chip order, one segment per word: from the fetch
  // chip to the end of the word or of the primary period, whichever is first.
  logic      [CODEMEM_BIT_ADDR_W-1:0]                    fetch_bit_q;
  chip_sum_t                                             period_room_q;
  logic      [     WORD_OFFSET_W-1:0]                    fetch_offset;
  logic      [         SEGMENT_W-1:0]                    word_room;
  logic      [         SEGMENT_W-1:0]                    fetch_count;
  logic                                                  fetch_ends_period;
  logic                                                  fetch_take;

  logic      [          SEGMENTS-1:0][WORD_OFFSET_W-1:0] segment_offset_q;
  logic      [          SEGMENTS-1:0][    SEGMENT_W-1:0] segment_count_q;
  logic      [          SEGMENTS-1:0][    CODEMEM_W-1:0] segment_word_q;
  logic      [          SEGMENTS-1:0]                    segment_ready_q;
  logic                                                  alloc_index_q;
  logic                                                  fill_index_q;
  logic                                                  read_index_q;
  logic      [          SEGMENTS-1:0]                    read_select_q;
  logic      [                   1:0]                    allocated_q;
  logic      [                   2:0]                    outstanding_q;
  logic      [                   2:0]                    discard_q;
  logic                                                  response_kept;
  logic                                                  segment_done;
  logic      [ $clog2(QUEUE + 1)-1:0]                    unload;

  // The next bit address and the chips left in the period are kept as
  // registers, so a request needs no add before its size is known. A
  // segment that does not end the period runs to the end of its word, so
  // the next address is the following word.
  assign fetch_offset      = fetch_bit_q[WORD_OFFSET_W-1:0];
  assign fetch_addr        = fetch_bit_q[CODEMEM_BIT_ADDR_W-1:WORD_OFFSET_W];
  assign word_room         = SEGMENT_W'(CODEMEM_W) - SEGMENT_W'(fetch_offset);
  assign fetch_ends_period = (period_room_q <= CHIP_SUM_W'(word_room));
  assign fetch_count       = fetch_ends_period ? SEGMENT_W'(period_room_q) : word_room;
  assign fetch_valid       = memory && active_q && !load && (allocated_q < 2'(SEGMENTS));
  assign fetch_take        = fetch_valid && fetch_ready;
  assign response_kept     = fetch_rsp_valid && (discard_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      discard_q     <= '0;
    end else begin
      outstanding_q <= outstanding_q + 3'(fetch_take) - 3'(fetch_rsp_valid);
      if (clear || load) begin
        discard_q <= outstanding_q - 3'(fetch_rsp_valid);
      end else if (fetch_rsp_valid && (discard_q != '0)) begin
        discard_q <= discard_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || load) begin
      alloc_index_q   <= 1'b0;
      fill_index_q    <= 1'b0;
      read_index_q    <= 1'b0;
      read_select_q   <= SEGMENTS'(1);
      allocated_q     <= '0;
      segment_ready_q <= '0;
    end else begin
      if (fetch_take) begin
        alloc_index_q <= !alloc_index_q;
      end
      if (response_kept) begin
        fill_index_q                  <= !fill_index_q;
        segment_ready_q[fill_index_q] <= 1'b1;
      end
      if (segment_done) begin
        read_index_q                  <= !read_index_q;
        read_select_q                 <= {read_select_q[SEGMENTS-2:0], read_select_q[SEGMENTS-1]};
        segment_ready_q[read_index_q] <= 1'b0;
      end
      allocated_q <= allocated_q + 2'(fetch_take) - 2'(segment_done);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      fetch_bit_q   <= load_position_q.fetch_bit;
      period_room_q <= load_position_q.period_room;
    end else if (fetch_take) begin
      fetch_bit_q   <= fetch_ends_period ? base : {fetch_addr + 1'b1, WORD_OFFSET_W'(0)};
      period_room_q <= fetch_ends_period ? length_q : period_room_q - CHIP_SUM_W'(word_room);
    end
    // A segment keeps its next bit and the chips it has left, so the
    // unloader needs no add ahead of its shifter.
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      if ((unload != '0) && (read_index_q == 1'(segment))) begin
        segment_offset_q[segment] <= segment_offset_q[segment] + WORD_OFFSET_W'(unload);
        segment_count_q[segment]  <= segment_count_q[segment] - SEGMENT_W'(unload);
      end
    end
    // The next free segment takes the size of the pending request in every
    // cycle and keeps it once the request is taken. The grant arrives late
    // through two arbiters, so it is kept off these registers.
    if (allocated_q < 2'(SEGMENTS)) begin
      segment_offset_q[alloc_index_q] <= fetch_offset;
      segment_count_q[alloc_index_q]  <= fetch_count;
    end
    if (response_kept) begin
      segment_word_q[fill_index_q] <= fetch_rsp_data;
    end
  end

  // ==========================================================================
  // Chip queue
  // ==========================================================================

  logic [        QUEUE-1:0]                    queue_q;
  logic [QUEUE_COUNT_W-1:0]                    count_q;
  logic                                        count_four_q;
  logic                                        count_room_q;
  logic [QUEUE_COUNT_W-1:0]                    count_sum;
  logic                                        count_four_next;
  logic                                        count_room_next;
  logic [     SEGMENTS-1:0][       UNLOAD-1:0] segment_bits;
  logic [     SEGMENTS-1:0][QUEUE_COUNT_W-1:0] segment_unload;
  logic [     SEGMENTS-1:0]                    segment_last;
  logic [       UNLOAD-1:0]                    unload_bits;
  logic                                        unload_go;
  logic [       SHIFTS-1:0]                    take_select;
  logic [       SHIFTS-1:0][QUEUE_COUNT_W-1:0] remaining;
  logic [QUEUE_COUNT_W-1:0]                    count_next;
  logic [     SEGMENTS-1:0]                    segment_go;
  logic                                        count_high;
  logic [     SEGMENTS-1:0][  SMALL_SUM_W-1:0] small_sum;
  logic [       SHIFTS-1:0]                    four_held;
  logic [     SEGMENTS-1:0][       SHIFTS-1:0] four_after;
  logic [       SHIFTS-1:0]                    four_select;

  // Both segments are shifted and sized at once, and the read index only
  // picks the results, to keep it off the wide word select.
  always_comb begin
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      segment_bits[segment] = UNLOAD'(segment_word_q[segment] >> segment_offset_q[segment]);
      segment_unload[segment] = (segment_count_q[segment] < SEGMENT_W'(UNLOAD)) ?
          QUEUE_COUNT_W'(segment_count_q[segment]) : QUEUE_COUNT_W'(UNLOAD);
      segment_last[segment] = (segment_unload[segment] != '0) &&
          (SEGMENT_W'(segment_unload[segment]) == segment_count_q[segment]);
    end
  end

  // An LFSR source shifts its unused queue with every take but keeps its
  // count at zero, so the take waits for no code-source flag.
  assign take_select = head_take;

  // The chip data is picked by a one-hot copy of the read index, which
  // keeps the index fanout off the queue insert.
  always_comb begin
    unload_bits = '0;
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      unload_bits = unload_bits | (segment_bits[segment] & {UNLOAD{read_select_q[segment]}});
    end
  end

  // A whole unload step fits while the queue holds at most QUEUE - 8 chips.
  // At a primary wrap the end of the period and a base that is not
  // word-aligned give two short segments in a row, and the next full word is
  // requested only once the first of them is unloaded. The queue is 96 deep,
  // so that at full rate its count stays at the engine's 32-chip issue
  // threshold or above through that read and a few cycles of port waiting.
  assign unload_go    = memory && segment_ready_q[read_index_q] && count_room_q;
  assign unload       = unload_go ? segment_unload[read_index_q] : '0;
  assign segment_done = unload_go && segment_last[read_index_q];

  // The count and its tests of the next cycle are formed for every take
  // and registered with the count, so the late one-hot take only picks one.
  assign count_sum    = count_q + unload;

  always_comb begin
    count_next      = '0;
    count_room_next = 1'b0;
    for (int step = 0; step < SHIFTS; step++) begin
      remaining[step] = count_sum - QUEUE_COUNT_W'(step);
      if (take_select[step]) begin
        count_next      = count_next | remaining[step];
        count_room_next = count_room_next || (remaining[step] <= QUEUE_COUNT_W'(QUEUE - UNLOAD));
      end
    end
  end

  // The four-chip test of every take is formed without the count sum. A
  // count of eight or more passes every take, and below that only its low
  // bits and the unload of each segment are added. A take never exceeds
  // the queued count, which the checker asserts, so no take wraps.
  assign count_high = |count_q[QUEUE_COUNT_W-1:SMALL_W];

  always_comb begin
    for (int segment = 0; segment < SEGMENTS; segment++) begin
      segment_go[segment] = memory && segment_ready_q[segment] && count_room_q &&
          read_select_q[segment];
      small_sum[segment] = SMALL_SUM_W'(count_q[SMALL_W-1:0]) +
          SMALL_SUM_W'(segment_unload[segment]);
    end
    for (int step = 0; step < SHIFTS; step++) begin
      four_held[step] = count_high ||
          (SMALL_SUM_W'(count_q[SMALL_W-1:0]) >= SMALL_SUM_W'(STEPS + step));
      four_select[step] = four_held[step] && (segment_go == '0);
      for (int segment = 0; segment < SEGMENTS; segment++) begin
        four_after[segment][step] = count_high ||
            (small_sum[segment] >= SMALL_SUM_W'(STEPS + step));
        four_select[step] = four_select[step] || (four_after[segment][step] && segment_go[segment]);
      end
    end
  end

  assign count_four_next = |(take_select & four_select);

  // Shift out the taken chips and append the unloaded ones behind the rest
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q      <= '0;
      count_four_q <= 1'b0;
      count_room_q <= 1'b1;
    end else if (load) begin
      count_q      <= '0;
      count_four_q <= !memory;
      count_room_q <= 1'b1;
    end else begin
      count_q      <= memory ? count_next : '0;
      count_four_q <= !memory || count_four_next;
      count_room_q <= count_room_next;
    end
  end

  // Arriving chips are placed above the held ones first, and the taken
  // chips then leave at the bottom, so only the take is late in the cycle.
  logic [QUEUE-1:0] held;
  logic [QUEUE-1:0] merged;

  assign held   = queue_q & ((QUEUE'(1) << count_q) - 1'b1);
  assign merged = held | (QUEUE'(unload_bits) << count_q);

  always_ff @(posedge clk) begin
    for (int step = 0; step < SHIFTS; step++) begin
      if (take_select[step]) begin
        queue_q <= merged >> step;
      end
    end
  end

  // ==========================================================================
  // Head output
  // ==========================================================================

  // Only a three-chip code wraps twice in four steps, and its second wrap
  // is at step 3, so the first four chips see at most one wrap. Their
  // secondary bits come from the index as held and one wrap on.
  logic [SECONDARY_W-1:0] head_secondary_once;
  logic [      STEPS-1:0] head_wrapped;
  logic                   head_secondary_bit;
  logic                   head_secondary_once_bit;

  assign head_secondary_once     = secondary_step(head_q.secondary, secondary_last_q);
  assign head_secondary_bit      = secondary_word[head_q.secondary];
  assign head_secondary_once_bit = secondary_word[head_secondary_once];

  always_comb begin
    for (int step = 0; step < STEPS; step++) begin
      head_wrapped[step] = 1'b0;
      for (int earlier = 0; earlier < step; earlier++) begin
        head_wrapped[step] = head_wrapped[step] || head_wrap[earlier];
      end
      head_value[step] = (memory ? queue_q[step] : head_code[step]) ^
          (head_wrapped[step] ? head_secondary_once_bit : head_secondary_bit);
      head_secondary[step] = head_wrapped[step] ? head_secondary_once : head_q.secondary;
    end
    head_available = memory ? count_q : '1;
    head_four      = count_four_q;
  end

endmodule
