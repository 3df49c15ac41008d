// ============================================================================
// tb_acq_ref.svh : reference capture arithmetic and stimulus values
// ============================================================================

// ============================================================================
// Stimulus values
// ============================================================================

function automatic int unsigned mix32(input longint unsigned value);
  longint unsigned x = value * 64'h9E37_79B9_7F4A_7C15 + 64'h632B_E59B_D9B4_E019;
  x = x ^ (x >> 29);
  x = x * 64'hBF58_476D_1CE4_E5B9;
  x = x ^ (x >> 32);
  return x[31:0];
endfunction

// Ring sample of a band, a 4-bit two's complement pair from -7 to +7
function automatic logic [7:0] ring_sample(input int band, input longint unsigned index);
  int unsigned h = mix32(index * 4 + longint'(band) + 64'h1000);
  int i_level = int'(h % 15) - 7;
  int q_level = int'((h >> 8) % 15) - 7;
  return {4'(q_level), 4'(i_level)};
endfunction

function automatic logic [63:0] ring_word(input int band, input longint unsigned word_index);
  logic [63:0] word;
  for (int lane = 0; lane < 8; lane++) begin
    word[8*lane+:8] = ring_sample(band, word_index * 8 + longint'(lane));
  end
  return word;
endfunction

// Raw ADC codes of a receiver count: {l5, l1_q, l1_i}
function automatic logic [11:0] raw_codes(input longint unsigned count);
  return 12'(mix32(count ^ 64'h55AA_0000_1234));
endfunction

// Byte of snapshot memory at a byte address
function automatic logic [7:0] memory_byte(input longint unsigned address);
  return 8'(mix32(address + 64'h7700_0000));
endfunction

// ============================================================================
// Mixer and decimator
// ============================================================================

function automatic int trig_cos(input int k);
  real value = 127.0 * $cos(2.0 * 3.14159265358979323846 * real'(k) / 64.0);
  return int'($floor(value + 0.5));
endfunction

function automatic int trig_sin(input int k);
  real value = 127.0 * $sin(2.0 * 3.14159265358979323846 * real'(k) / 64.0);
  return int'($floor(value + 0.5));
endfunction

function automatic int signed_nibble(input logic [3:0] nibble);
  return int'($signed(nibble));
endfunction

function automatic int requant_shift(input longint unsigned step, input bit raw);
  int high = 16;
  for (int bit_index = 16; bit_index < 24; bit_index++) begin
    if (step[bit_index]) high = bit_index;
  end
  return 7 + (high - 16) / 2 + (raw ? 1 : 0);
endfunction

function automatic int sat7(input longint value);
  if (value > 7) return 7;
  if (value < -7) return -7;
  return int'(value);
endfunction

// Floor shift of a signed value
function automatic longint floor_shift(input longint value, input int shift);
  return value >>> shift;
endfunction

// Decimated capture of the input levels. Output j sums the inputs m with
// floor(m 2^16 / step) = j. Returns the outputs formed from the inputs given,
// at most count of them.
function automatic void decimate(input int level_i[$], input int level_q[$],
                                 input int unsigned mixer, input longint unsigned step,
                                 input bit raw, input int count, output logic [7:0] result[$]);
  longint sum_i = 0;
  longint sum_q = 0;
  int shift = requant_shift(step, raw);
  longint half = longint'(1) << (shift - 1);
  result = {};
  for (int m = 0; m < level_i.size() && result.size() < count; m++) begin
    int unsigned phase = mixer * m;
    int k = int'(phase >> 26);
    int c = trig_cos(k);
    int s = trig_sin(k);
    longint next_output = (longint'(m + 1) << 16) / longint'(step);
    longint this_output = (longint'(m) << 16) / longint'(step);
    sum_i += longint'(level_i[m] * c + level_q[m] * s);
    sum_q += longint'(level_q[m] * c - level_i[m] * s);
    if (next_output != this_output) begin
      int y_i = sat7(floor_shift(sum_i + half, shift));
      int y_q = sat7(floor_shift(sum_q + half, shift));
      result.push_back({4'(y_q), 4'(y_i)});
      sum_i = 0;
      sum_q = 0;
    end
  end
endfunction

// Input samples a decimated capture of count outputs needs
function automatic int inputs_needed(input longint unsigned step, input int count);
  return int'((longint'(count) * longint'(step) + 65535) >> 16) + 1;
endfunction
