/* ============================================================================
 * corr_ref.c : sample-by-sample channel reference for the engine testbench
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#define CHANNELS     8
#define COMMANDS     64
#define RECORDS      64
#define RECORD_WORDS 16
#define CODE_MAX     16383
#define BACK_CHIPS   16
#define BLOCK_SAMPLES 1024

enum { CMD_CODE_RATE = 1, CMD_CARRIER_RATE = 2, CMD_SLEW = 3, CMD_TAPS = 4, CMD_STOP = 5 };
enum { FLAG_FIRST = 0, FLAG_SLEW = 1, FLAG_RATE = 2, FLAG_FINAL = 6, FLAG_RING_OFF = 7 };
enum { TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL, TAP_DP, TAPS };

typedef struct {
  int memory;
  uint32_t feedback[2], output[2], init[2];
  uint32_t base;
  int secondary_length;
  int secondary_word;
  uint8_t code[CODE_MAX];
  uint16_t lfsr[2][CODE_MAX]; /* register states at each chip */
} component_t;

typedef struct {
  uint32_t epoch;
  int kind;
  int64_t value;
} command_t;

typedef struct {
  int band, length, periods, modulation, data_enable, dump_enable;
  component_t component[2];

  int active, stopped;
  int64_t next, start;
  uint32_t epoch;
  int period, chip, secondary[2], period_end;
  uint32_t fraction;
  uint64_t carrier;
  uint32_t code_rate;
  int32_t carrier_rate;
  int32_t taps[4]; /* VE, E, L, VL */
  uint32_t acc[TAPS][2];
  uint32_t count;
  int flags;

  command_t command[COMMANDS];
  int commands;
  int64_t tic;
  int tic_valid;

  uint32_t record[RECORDS][RECORD_WORDS];
  int records;
  int boundary_seen, update_used, tic_latched;
  int64_t slew_sample;  /* first sample after the last slew */
  int slew_quotient;    /* primary wraps of the last slew */
  int slew_secondary;   /* pilot secondary index before it */
} channel_t;

static channel_t channels[CHANNELS];
static uint32_t sample_seed = 1;

/* ==========================================================================
 * Stimulus: sub-band samples and code memory
 * ========================================================================== */

static uint32_t mix(uint32_t x) {
  x ^= x >> 16;
  x *= 0x7feb352dU;
  x ^= x >> 15;
  x *= 0x846ca68bU;
  x ^= x >> 16;
  return x;
}

void cref_seed(int seed) { sample_seed = (uint32_t)seed * 2654435761U + 12345U; }

/* One ring sample {q, i}, each a 4-bit value from -7 to +7 */
int cref_sample(int band, long long index) {
  uint32_t h = mix(sample_seed ^ mix((uint32_t)index ^ mix((uint32_t)(index >> 32) + 77U * (uint32_t)band)));
  int i = (int)(h % 15U) - 7;
  int q = (int)((h >> 8) % 15U) - 7;
  return ((q & 15) << 4) | (i & 15);
}

unsigned cref_codemem(int word, int part) {
  return mix(sample_seed * 31U + (uint32_t)word * 4U + (uint32_t)part + 0x51ed270bU);
}

static int codemem_bit(uint32_t bit) {
  bit &= (1U << 19) - 1U;
  return (int)((cref_codemem((int)(bit >> 7), (int)((bit >> 5) & 3U)) >> (bit & 31U)) & 1U);
}

/* ==========================================================================
 * Codes
 * ========================================================================== */

static int parity(uint32_t x) { return __builtin_parity(x); }

static int floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return (int)q;
}

static int floor_mod(int64_t a, int64_t b) { return (int)(a - (int64_t)floor_div(a, b) * b); }

static void build_code(channel_t *c, int which) {
  component_t *p = &c->component[which];
  uint32_t r1 = p->init[0], r2 = p->init[1];
  for (int chip = 0; chip < c->length; chip++) {
    p->lfsr[0][chip] = (uint16_t)r1;
    p->lfsr[1][chip] = (uint16_t)r2;
    if (p->memory)
      p->code[chip] = (uint8_t)codemem_bit(p->base + (uint32_t)chip);
    else
      p->code[chip] = (uint8_t)(parity(r1 & p->output[0]) ^ parity(r2 & p->output[1]));
    r1 = ((r1 << 1) & 0x3FFFU) | (uint32_t)parity(r1 & p->feedback[0]);
    r2 = ((r2 << 1) & 0x3FFFU) | (uint32_t)parity(r2 & p->feedback[1]);
  }
}

static int secondary_bit(const component_t *p, int index) {
  return (int)((cref_codemem(p->secondary_word, index >> 5) >> (index & 31)) & 1U);
}

static int min_epoch(const channel_t *c) { return (c->band == 1) ? 256 : 512; }

/* ==========================================================================
 * Set-up
 * ========================================================================== */

void cref_channel(int ch, int band, int length, int periods, int modulation, int data_enable,
                  int dump_enable) {
  channel_t *c = &channels[ch];
  memset(c, 0, sizeof(*c));
  c->band = band;
  c->length = length;
  c->periods = periods;
  c->modulation = modulation;
  c->data_enable = data_enable;
  c->dump_enable = dump_enable;
}

void cref_component(int ch, int which, int memory, int feedback1, int output1, int init1,
                    int feedback2, int output2, int init2, int base, int secondary_length,
                    int secondary_word) {
  channel_t *c = &channels[ch];
  component_t *p = &c->component[which];
  p->memory = memory;
  p->feedback[0] = (uint32_t)feedback1;
  p->output[0] = (uint32_t)output1;
  p->init[0] = (uint32_t)init1;
  p->feedback[1] = (uint32_t)feedback2;
  p->output[1] = (uint32_t)output2;
  p->init[1] = (uint32_t)init2;
  p->base = (uint32_t)base;
  p->secondary_length = secondary_length;
  p->secondary_word = secondary_word;
  build_code(c, which);
}

void cref_start(int ch, long long n0, int e0, int period, int chip, int secondary,
                unsigned fraction, unsigned carrier_phase, int carrier_cycles, unsigned code_rate,
                int carrier_rate, int ve, int e, int l, int vl) {
  channel_t *c = &channels[ch];
  c->active = 1;
  c->stopped = 0;
  c->next = n0;
  c->start = n0;
  c->epoch = (uint32_t)e0;
  c->period = period;
  c->chip = chip;
  c->secondary[0] = secondary;
  c->secondary[1] = secondary;
  c->fraction = fraction;
  c->carrier = ((uint64_t)(uint32_t)carrier_cycles << 32) | carrier_phase;
  c->code_rate = code_rate;
  c->carrier_rate = carrier_rate;
  c->taps[0] = ve;
  c->taps[1] = e;
  c->taps[2] = l;
  c->taps[3] = vl;
  c->period_end = c->periods;
  {
    int remaining = c->periods * c->length - (period * c->length + chip);
    if (remaining < min_epoch(c) || (remaining == min_epoch(c) && fraction != 0))
      c->period_end = 2 * c->periods;
  }
  c->flags = 1 << FLAG_FIRST;
  c->commands = 0;
  c->records = 0;
  c->tic_valid = 0;
}

void cref_command(int ch, int epoch, int kind, long long value) {
  channel_t *c = &channels[ch];
  if (c->commands < COMMANDS) {
    c->command[c->commands].epoch = (uint32_t)epoch;
    c->command[c->commands].kind = kind;
    c->command[c->commands].value = value;
    c->commands++;
  }
}

void cref_tic(int ch, long long sample) {
  channels[ch].tic = sample;
  channels[ch].tic_valid = 1;
}

/* ==========================================================================
 * Commands at an epoch
 * ========================================================================== */

typedef struct {
  int valid, code_rate_valid, carrier_rate_valid, taps_valid, slew_valid, stop;
  uint32_t code_rate;
  int32_t carrier_rate;
  int64_t taps;
  int32_t slew;
} merged_t;

static merged_t merge(const channel_t *c, uint32_t epoch) {
  merged_t m;
  memset(&m, 0, sizeof(m));
  for (int i = 0; i < c->commands; i++) {
    const command_t *k = &c->command[i];
    if (k->epoch != epoch) continue;
    m.valid = 1;
    switch (k->kind) {
      case CMD_CODE_RATE: m.code_rate_valid = 1; m.code_rate = (uint32_t)k->value; break;
      case CMD_CARRIER_RATE: m.carrier_rate_valid = 1; m.carrier_rate = (int32_t)k->value; break;
      case CMD_TAPS: m.taps_valid = 1; m.taps = k->value; break;
      case CMD_SLEW: m.slew_valid = 1; m.slew = (int32_t)k->value; break;
      case CMD_STOP: m.stop = 1; break;
      default: break;
    }
  }
  return m;
}

typedef struct {
  int fraction, quotient, chip, period, lengthened;
} slew_t;

/* A slew at the start sample is added to the start position, and a nonzero
   start fraction then counts as a nonzero s_f */
static slew_t slew_position(const channel_t *c, int32_t slew, int at_start) {
  slew_t s;
  int64_t whole = (int64_t)slew >> 8;
  int64_t epoch_chips = (int64_t)c->periods * c->length;
  int64_t chip = at_start ? c->chip : 0;
  int64_t target = (at_start ? (int64_t)c->period * c->length : 0) + chip + whole;
  int64_t remaining = epoch_chips - floor_mod(target, epoch_chips);
  int fractional = (slew & 255) != 0 || (at_start && c->fraction != 0);
  s.fraction = slew & 255;
  s.quotient = floor_div(chip + whole, c->length);
  s.chip = floor_mod(target, c->length);
  s.period = floor_mod(target, epoch_chips) / c->length;
  s.lengthened = remaining < min_epoch(c) || (remaining == min_epoch(c) && fractional);
  return s;
}

static void advance_chip(channel_t *c) {
  c->chip++;
  if (c->chip == c->length) {
    c->chip = 0;
    c->period++;
    for (int w = 0; w < 2; w++) c->secondary[w] = (c->secondary[w] + 1) % c->component[w].secondary_length;
  }
}

static void apply(channel_t *c, const merged_t *m, int at_start) {
  if (!m->valid) return;
  c->update_used = 1;
  if (m->code_rate_valid) c->code_rate = m->code_rate;
  if (m->carrier_rate_valid) c->carrier_rate = m->carrier_rate;
  if (m->code_rate_valid || m->carrier_rate_valid) c->flags |= 1 << FLAG_RATE;
  if (m->taps_valid) {
    for (int t = 0; t < 4; t++) c->taps[t] = (int16_t)(m->taps >> (16 * t));
  }
  if (m->slew_valid) {
    slew_t s = slew_position(c, m->slew, at_start);
    uint64_t sum;
    c->slew_quotient = s.quotient;
    c->slew_secondary = c->secondary[0];
    c->chip = s.chip;
    c->period = s.period;
    for (int w = 0; w < 2; w++)
      c->secondary[w] = floor_mod((int64_t)c->secondary[w] + s.quotient, c->component[w].secondary_length);
    c->period_end = s.lengthened ? 2 * c->periods : c->periods;
    sum = (uint64_t)c->fraction + ((uint64_t)s.fraction << 24);
    c->fraction = (uint32_t)sum;
    if (sum >> 32) advance_chip(c);
    c->flags |= 1 << FLAG_SLEW;
    c->slew_sample = c->next;
  }
}

/* ==========================================================================
 * Correlation
 * ========================================================================== */

static int table_cos(int k) { return (int)lround(31.0 * cos(2.0 * M_PI * k / 64.0)); }
static int table_sin(int k) { return (int)lround(31.0 * sin(2.0 * M_PI * k / 64.0)); }

static int replica(const channel_t *c, int tap) {
  int which = (tap == TAP_DP) ? 1 : 0;
  const component_t *p = &c->component[which];
  int32_t offset = 0;
  int64_t position, delta;
  uint32_t phase;
  int chip, wraps, index, value, sc1, sc6;

  if (tap == TAP_DP && !c->data_enable) return 0;
  if (tap == TAP_VE) offset = c->taps[0];
  if (tap == TAP_E) offset = c->taps[1];
  if (tap == TAP_L) offset = c->taps[2];
  if (tap == TAP_VL) offset = c->taps[3];

  position = (int64_t)c->fraction + (int64_t)offset * (1 << 24);
  delta = position >> 32;
  phase = (uint32_t)position;
  chip = c->chip + (int)delta;
  wraps = floor_div(chip, c->length);
  chip -= wraps * c->length;
  index = floor_mod((int64_t)c->secondary[which] + wraps, p->secondary_length);
  value = (p->code[chip] ^ secondary_bit(p, index)) ? -1 : 1;

  sc1 = (phase < 0x80000000U) ? 1 : -1;
  sc6 = ((((uint64_t)phase * 12U) >> 32) & 1U) ? -1 : 1;
  switch (c->modulation) {
    case 0: return value;
    case 1: return value * sc1;
    default: return value * ((tap == TAP_DP) ? (3 * sc1 + sc6) : (3 * sc1 - sc6));
  }
}

static uint32_t *new_record(channel_t *c) {
  uint32_t *r;
  if (c->records >= RECORDS) abort();
  r = c->record[c->records++];
  memset(r, 0, RECORD_WORDS * sizeof(uint32_t));
  return r;
}

/* A channel with DUMP_ENABLE clear still dumps toward the loop engine, with
   the engine's ring-off mark in flag bit 7. */
static void write_dump(channel_t *c, int ch, int64_t last, int final) {
  uint32_t *r = new_record(c);
  uint32_t flags = (uint32_t)(c->flags | (final << FLAG_FINAL));
  if (!c->dump_enable) flags |= 1U << FLAG_RING_OFF;
  r[0] = 1U | ((uint32_t)c->band << 4) | ((uint32_t)ch << 6) | (flags << 16);
  r[1] = c->epoch;
  r[2] = (c->count & 0xFFFFFFU) | ((uint32_t)(last & 0xFF) << 24);
  r[3] = (uint32_t)(last >> 8);
  for (int t = 0; t < TAPS; t++) {
    r[4 + 2 * t] = c->acc[t][0];
    r[5 + 2 * t] = c->acc[t][1];
  }
}

static void write_tic(channel_t *c, int ch) {
  int shift = (c->band == 0) ? 2 : (c->band == 1) ? 3 : 1;
  uint64_t count = (uint64_t)c->tic << shift;
  uint32_t *r = new_record(c);
  r[0] = 4U | ((uint32_t)c->band << 4) | ((uint32_t)ch << 6);
  r[1] = (uint32_t)count;
  r[2] = (uint32_t)(count >> 32);
  r[3] = c->epoch;
  r[4] = ((uint32_t)c->period & 0x1FFU) | ((uint32_t)c->chip << 10) | ((uint32_t)c->secondary[0] << 24);
  r[5] = c->fraction;
  r[6] = (uint32_t)c->carrier;
  r[7] = (uint32_t)(c->carrier >> 32);
  r[8] = c->code_rate;
  r[9] = (uint32_t)c->carrier_rate;
  c->tic_latched = 1;
}

/* Dump of the epoch that ended at sample `last`, then its successor's commands */
static void epoch_boundary(channel_t *c, int ch, int64_t last) {
  merged_t m = merge(c, c->epoch + 1);
  write_dump(c, ch, last, m.stop);
  c->boundary_seen = 1;
  c->epoch++;
  c->period = 0;
  c->period_end = c->periods;
  c->count = 0;
  memset(c->acc, 0, sizeof(c->acc));
  c->flags = 0;
  if (m.stop) {
    c->stopped = 1;
    c->update_used = 1;
  } else {
    apply(c, &m, 0);
  }
}

/* Whether sample n, about to be correlated, is the last of its epoch */
static int ends_epoch(const channel_t *c) {
  uint64_t sum = (uint64_t)c->fraction + c->code_rate;
  return (sum >> 32) && (c->chip + 1 == c->length) && (c->period + 1 == c->period_end);
}

/* Process samples up to (not including) end; returns the records waiting.
   A run from the start sample leaves out the last sample of its block when
   the start epoch ends on it, because it holds only the start epoch's
   commands, and the next run ends that epoch with those of its successor.
   Any other run ends an epoch on its block's last sample itself. */
int cref_run(int ch, long long end) {
  channel_t *c = &channels[ch];
  int start_run = c->next == c->start;
  c->boundary_seen = 0;
  c->update_used = 0;
  c->tic_latched = 0;
  while (c->active && !c->stopped && c->next < end) {
    int64_t n = c->next;
    int sample, si, sq, k, cosine, sine, wiped_i, wiped_q;
    uint64_t sum;

    if (n == c->start) {
      merged_t m = merge(c, c->epoch);
      if (m.stop) {
        c->stopped = 1;
        c->update_used = 1;
        break;
      }
      apply(c, &m, 1);
    }

    if (start_run && n == end - 1 && end % BLOCK_SAMPLES == 0 && ends_epoch(c)) break;

    if (c->tic_valid && c->tic == n) {
      write_tic(c, ch);
      c->tic_valid = 0;
    }

    sample = cref_sample(c->band, n);
    si = ((sample & 15) ^ 8) - 8;
    sq = (((sample >> 4) & 15) ^ 8) - 8;
    k = (int)((uint32_t)c->carrier >> 26);
    cosine = table_cos(k);
    sine = table_sin(k);
    wiped_i = si * cosine + sq * sine;
    wiped_q = sq * cosine - si * sine;
    for (int t = 0; t < TAPS; t++) {
      int r = replica(c, t);
      c->acc[t][0] += (uint32_t)(wiped_i * r);
      c->acc[t][1] += (uint32_t)(wiped_q * r);
    }
    c->count++;

    sum = (uint64_t)c->fraction + c->code_rate;
    c->fraction = (uint32_t)sum;
    c->carrier += (uint64_t)(int64_t)c->carrier_rate;
    c->next = n + 1;
    if (sum >> 32) {
      advance_chip(c);
      if (c->period == c->period_end) epoch_boundary(c, ch, n);
    }
  }
  return c->records;
}

/* Sample at which the run up to `end` would apply a slew, or -1. The run is
   made on a copy, so the channel is left as it was. */
long long cref_slew_sample(int ch, long long end) {
  static channel_t saved;
  long long sample;
  saved = channels[ch];
  channels[ch].slew_sample = -1;
  cref_run(ch, end);
  sample = channels[ch].slew_sample;
  channels[ch] = saved;
  return sample;
}

/* Primary wraps of the last slew applied and the pilot secondary index
   before it */
void cref_last_slew(int ch, int *quotient, int *secondary) {
  *quotient = channels[ch].slew_quotient;
  *secondary = channels[ch].slew_secondary;
}

/* ==========================================================================
 * Results
 * ========================================================================== */

/* Oldest record of the channel; returns 0 when there is none */
int cref_pop(int ch, unsigned *words) {
  channel_t *c = &channels[ch];
  if (c->records == 0) return 0;
  memcpy(words, c->record[0], RECORD_WORDS * sizeof(uint32_t));
  memmove(c->record[0], c->record[1], (size_t)(c->records - 1) * sizeof(c->record[0]));
  c->records--;
  return 1;
}

/* Job flags of the last run: boundary, update used, stopped, TIC latched */
int cref_flags(int ch) {
  channel_t *c = &channels[ch];
  return c->boundary_seen | (c->update_used << 1) | (c->stopped << 2) | (c->tic_latched << 3);
}

/* Window tail of a chip: chip (j - 16) mod L and the wraps crossed back */
static int back_chip(const channel_t *c, int chip, int *wraps) {
  int x = chip - BACK_CHIPS;
  *wraps = 0;
  while (x < 0) {
    x += c->length;
    (*wraps)++;
  }
  return x;
}

/* Context words in a fixed order, see the testbench */
void cref_state(int ch, unsigned *words) {
  channel_t *c = &channels[ch];
  int wraps, tail = back_chip(c, c->chip, &wraps);
  memset(words, 0, 48 * sizeof(unsigned));
  words[0] = (uint32_t)c->next;
  words[1] = (uint32_t)((uint64_t)c->next >> 32);
  words[2] = c->epoch;
  words[3] = (uint32_t)c->period;
  words[4] = (uint32_t)(c->period_end == 2 * c->periods);
  words[5] = (uint32_t)c->chip;
  words[6] = c->fraction;
  for (int w = 0; w < 2; w++) {
    const component_t *p = &c->component[w];
    words[7 + 3 * w] = p->lfsr[0][tail];
    words[8 + 3 * w] = p->lfsr[1][tail];
    words[9 + 3 * w] = (uint32_t)floor_mod((int64_t)c->secondary[w] - wraps, p->secondary_length);
  }
  words[13] = (uint32_t)c->carrier;
  words[14] = (uint32_t)(c->carrier >> 32);
  words[15] = c->code_rate;
  words[16] = (uint32_t)c->carrier_rate;
  for (int t = 0; t < 4; t++) words[17 + t] = (uint32_t)(c->taps[t] & 0xFFFF);
  for (int t = 0; t < TAPS; t++) {
    words[21 + 2 * t] = c->acc[t][0];
    words[22 + 2 * t] = c->acc[t][1];
  }
  words[33] = c->count;
  words[34] = (uint32_t)c->flags;
  words[35] = (uint32_t)c->stopped;
}

/* Merged update for an epoch as the scheduler stages it */
int cref_update(int ch, int epoch, unsigned *words) {
  channel_t *c = &channels[ch];
  merged_t m = merge(c, (uint32_t)epoch);
  memset(words, 0, 24 * sizeof(unsigned));
  if (!m.valid) return 0;
  words[0] = (uint32_t)m.code_rate_valid;
  words[1] = m.code_rate;
  words[2] = (uint32_t)m.carrier_rate_valid;
  words[3] = (uint32_t)m.carrier_rate;
  words[4] = (uint32_t)m.taps_valid;
  words[5] = (uint32_t)m.taps;
  words[6] = (uint32_t)((uint64_t)m.taps >> 32);
  words[7] = (uint32_t)m.slew_valid;
  words[8] = (uint32_t)m.slew;
  words[9] = (uint32_t)m.stop;
  if (m.slew_valid) {
    slew_t s = slew_position(c, m.slew, c->next == c->start && (uint32_t)epoch == c->epoch);
    int wraps, tail = back_chip(c, s.chip, &wraps);
    words[10] = (uint32_t)s.fraction;
    words[11] = (uint32_t)s.chip;
    words[12] = (uint32_t)s.period;
    words[13] = (uint32_t)s.lengthened;
    for (int w = 0; w < 2; w++) {
      const component_t *p = &c->component[w];
      words[14 + 3 * w] = p->lfsr[0][tail];
      words[15 + 3 * w] = p->lfsr[1][tail];
      words[16 + 3 * w] = (uint32_t)floor_mod(s.quotient, p->secondary_length);
    }
  }
  return 1;
}
