/* ==========================================================================
 * kg_loop_model.c : loop engine reference model
 * ========================================================================== */

#include "kg_loop_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define BANDS            3
#define HISTORY          256
#define TAGS             256

#define KIND_DUMP        1
#define KIND_STATUS      2
#define KIND_STOP        3

#define STATUS_APPLIED   0

#define CMD_START        1
#define CMD_CODE_RATE    3
#define CMD_CARRIER_RATE 4
#define CMD_TAP_OFFSETS  6
#define CMD_LOOP_MODE    7
#define CMD_BANDWIDTH    8

/* Configuration word indexes */
#define WORD_CTRL               0
#define WORD_TAPS_EARLY         14
#define WORD_TAPS_LATE          15
#define WORD_START_CODE_RATE    20
#define WORD_START_CARRIER_RATE 21
#define WORD_AIDING             22
#define WORD_TONG               23
#define WORD_TONG_THRESHOLD     24
#define WORD_BUMP               25
#define CONFIG_WORDS            26

/* Bandwidth table words */
#define BW_K1            0
#define BW_K2            1
#define BW_K3            2
#define BW_F1            3
#define BW_F2            4
#define BW_D1            5
#define BW_D2            6
#define BW_CN0           7

/* Dump words of the pilot taps: VE, E, P, L, VL */
#define TAP_VE           0
#define TAP_E            1
#define TAP_P            2
#define TAP_L            3
#define TAP_VL           4
#define TAPS             5

#define CN0_WINDOW       32
#define CN0_Q_MAX        4095
#define CN0_SCALE        771
#define PHASE_LOCK_START 16384
#define COUNT_MAX        255
#define TWO_PI           6.283185307179586
#define C_LIMIT          ((int64_t)(((uint64_t)1 << 47) - 1))
#define CARRY_LOW        ((uint64_t)1 << 26)

static const int32_t cordic_angle[16] = {
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
    10430,   5215,    2608,   1304,   652,    326,   163,   81};

static const int band_log_rate[BANDS] = {6217, 5961, 6473};
static const double band_rate_hz[BANDS] = {20.46e6, 10.23e6, 40.92e6};
static const int64_t band_max_rate[BANDS] = {0x80000000LL, 0x40000000LL, 0x80000000LL};

/* ==========================================================================
 * Types
 * ========================================================================== */

typedef struct {
    int          valid;
    uint32_t     epoch;
    unsigned     state;
    int          mode;
    int          phase;
    int          dll;
    uint64_t     prompt;
    kgl_update_t update;
} history_t;

typedef struct {
    int      valid;
    unsigned estimate;
    double   estimate_double;
} cn0_figure_t;

static struct {
    int          ready;
    int          log_table[64];
    uint32_t     table[KGL_BW_ENTRIES][KGL_BW_WORDS];

    /* Stream model */
    kgl_state_t  stream[KGL_CHANNELS_MAX];
    uint32_t     stream_config[KGL_CHANNELS_MAX][CONFIG_WORDS];
    int          stream_argument[KGL_CHANNELS_MAX][TAGS];

    /* Figures of the channel model's dumps */
    history_t    history[KGL_CHANNELS_MAX][HISTORY];
    cn0_figure_t cn0[KGL_CHANNELS_MAX];
    double       phase_error_worst;
    double       carrier_error_worst;
    double       code_error_worst;
    int          clamps[3];
    int          saturations[3];
    int          code_limit_updates;
    int          code_low_carries;
} loop;

/* ==========================================================================
 * Integer helpers
 * ========================================================================== */

static int64_t floor_shift(int64_t a, int k)
{
    if (k == 0)
        return a;
    if (a >= 0)
        return a >> k;
    return -(int64_t)(((uint64_t)(-a) + ((1ULL << k) - 1)) >> k);
}

static int64_t wrap_bits(int64_t a, int bits)
{
    uint64_t mask = (1ULL << bits) - 1;
    uint64_t value = (uint64_t)a & mask;

    if (value >> (bits - 1))
        return (int64_t)value - (int64_t)(1ULL << bits);
    return (int64_t)value;
}

static int64_t clamp64(int64_t a, int64_t low, int64_t high)
{
    return a < low ? low : (a > high ? high : a);
}

static int64_t saturate_bits(int64_t a, int bits)
{
    int64_t high = ((int64_t)1 << (bits - 1)) - 1;

    return clamp64(a, -high - 1, high);
}

static int bit_length(uint64_t a)
{
    int bits = 0;

    while (a) {
        bits++;
        a >>= 1;
    }
    return bits;
}

static uint64_t square_root(uint64_t a)
{
    uint64_t r = (uint64_t)sqrtl((long double)a);

    while (r > 0 && r * r > a)
        r--;
    while ((r + 1) * (r + 1) <= a)
        r++;
    return r;
}

static void model_init(void)
{
    int f;

    if (loop.ready)
        return;
    for (f = 0; f < 64; f++)
        loop.log_table[f] = (int)lround(256.0 * log2(1.0 + f / 64.0));
    for (f = 0; f < 16; f++) {
        double angle = 16777216.0 * atan(ldexp(1.0, -f)) / TWO_PI;
        if (lround(angle) != cordic_angle[f])
            fprintf(stderr, "kg_loop_model: CORDIC angle %d differs from round(2^24 atan(2^-i) / 2 pi)\n", f);
    }
    loop.ready = 1;
}

/* ==========================================================================
 * CORDIC
 * ========================================================================== */

static int cordic_vector(int32_t in_x, int32_t in_y, uint64_t *magnitude)
{
    int64_t x;
    int64_t y;
    int64_t z;
    uint64_t largest;
    int shift;
    int i;

    if (in_x == 0 && in_y == 0) {
        *magnitude = 0;
        return 0;
    }

    /* Left half plane turned by half a cycle */
    if (in_x < 0) {
        x = -(int64_t)in_x;
        y = -(int64_t)in_y;
        z = wrap_bits(1 << 23, 24);
    } else {
        x = in_x;
        y = in_y;
        z = 0;
    }

    /* Normalized to [2^31, 2^32) */
    largest = (uint64_t)(x > llabs(y) ? x : llabs(y));
    shift = 32 - bit_length(largest);
    x *= (int64_t)1 << shift;
    y *= (int64_t)1 << shift;

    for (i = 0; i < 16; i++) {
        int64_t x_step = floor_shift(x, i);
        int64_t y_step = floor_shift(y, i);
        if (y >= 0) {
            x += y_step;
            y -= x_step;
            z = wrap_bits(z + cordic_angle[i], 24);
        } else {
            x -= y_step;
            y += x_step;
            z = wrap_bits(z - cordic_angle[i], 24);
        }
    }

    *magnitude = shift > 0 ? (uint64_t)floor_shift(x + ((int64_t)1 << (shift - 1)), shift)
                           : (uint64_t)x;
    return (int)wrap_bits(floor_shift(z + 128, 8), 16);
}

static int cordic_linear(int64_t y, uint64_t x)
{
    int shift;
    int64_t z = 0;
    int i;

    if (x == 0)
        return 0;
    shift = bit_length(x) - 32;
    if (shift > 0) {
        x >>= shift;
        y = floor_shift(y, shift);
    } else {
        x <<= -shift;
        y *= (int64_t)1 << -shift;
    }
    for (i = 0; i < 16; i++) {
        if (y >= 0) {
            y -= (int64_t)(x >> i);
            z += 1 << (15 - i);
        } else {
            y += (int64_t)(x >> i);
            z -= 1 << (15 - i);
        }
    }
    return (int)clamp64(z, -32767, 32767);
}

/* ==========================================================================
 * Loop arithmetic
 * ========================================================================== */

static int64_t coefficient(uint32_t word, int64_t x)
{
    int64_t mantissa = word & 0xFFFFu;
    int shift = (int)((word >> 16) & 31u);
    int64_t rounding = shift > 0 ? (int64_t)1 << (shift - 1) : 0;

    return floor_shift(mantissa * x + rounding, shift);
}

static double coefficient_double(uint32_t word)
{
    return ldexp((double)(word & 0xFFFFu), -(int)((word >> 16) & 31u));
}

/* The rate is a 32-bit value, so the product stays below 2^63 */
static int64_t aiding_product(uint32_t aiding, int64_t rate)
{
    return floor_shift((int64_t)aiding * rate, 16);
}

static int log_value(uint64_t x)
{
    int t = bit_length(x) - 1;
    int f = t >= 6 ? (int)((x >> (t - 6)) & 63u) : (int)((x << (6 - t)) & 63u);

    return 256 * t + loop.log_table[f];
}

static unsigned state_word(const kgl_state_t *s)
{
    return ((uint32_t)(s->cn0 & 0xFFu) << 16) | ((uint32_t)(s->phase_lock & 1) << 24) |
           ((uint32_t)(s->cn0_lock & 1) << 25) | ((uint32_t)(s->b & 15u) << 26);
}

/* ==========================================================================
 * Modes and updates
 * ========================================================================== */

static kgl_update_t *pending_find(kgl_state_t *s, uint32_t epoch)
{
    int i;

    for (i = 0; i < KGL_PENDING; i++) {
        if (s->pending[i].valid && s->pending[i].epoch == epoch)
            return &s->pending[i];
    }
    return NULL;
}

static kgl_update_t *pending_new(kgl_state_t *s, uint32_t epoch)
{
    kgl_update_t *slot = pending_find(s, epoch);
    int i;

    for (i = 0; !slot && i < KGL_PENDING; i++) {
        if (!s->pending[i].valid)
            slot = &s->pending[i];
    }
    if (!slot) {
        fprintf(stderr, "kg_loop_model: channel %d: more than %d loop updates pending\n",
                s->channel, KGL_PENDING);
        slot = &s->pending[0];
    }
    memset(slot, 0, sizeof(*slot));
    slot->valid = 1;
    slot->epoch = epoch;
    return slot;
}

/* Updates whose epoch has begun are spent */
static void pending_drop(kgl_state_t *s, uint32_t epoch)
{
    int i;

    for (i = 0; i < KGL_PENDING; i++) {
        if (s->pending[i].valid && (int32_t)(s->pending[i].epoch - epoch) <= 0)
            s->pending[i].valid = 0;
    }
}

/* Mode in force at `epoch`: a LOOP_MODE command of the epoch, else the mode
 * of the epoch before, switched to tracking by the loop's own update when
 * that mode is Tong or tracking. Each epoch is resolved once, at its
 * boundary or at its dump, whichever comes first. */
static int mode_resolve(kgl_state_t *s, uint32_t epoch)
{
    int command;
    int mode;
    kgl_update_t *update;

    if (s->mode_epoch == epoch)
        return s->mode;
    command = s->command_mode_valid && s->command_mode_epoch == epoch;
    mode = command ? s->command_mode : s->mode;
    update = pending_find(s, epoch);
    if (!command && update && update->to_tracking &&
        (mode == KGL_MODE_TRACKING || mode == KGL_MODE_TONG))
        mode = KGL_MODE_TRACKING;
    s->mode = mode;
    s->mode_epoch = epoch;
    return mode;
}

/* ==========================================================================
 * Records
 * ========================================================================== */

static void start_set_up(kgl_state_t *s, const uint32_t *config, const uint32_t *words)
{
    static const uint32_t zero[CONFIG_WORDS];
    int32_t carrier_rate;
    uint32_t code_rate;

    if (!config)
        config = zero;
    memset(s, 0, sizeof(*s));
    carrier_rate = (int32_t)config[WORD_START_CARRIER_RATE];
    code_rate = config[WORD_START_CODE_RATE];

    s->set_up = 1;
    s->channel = (int)((words[0] >> 6) & 127u);
    s->band = (int)((words[0] >> 4) & 3u);
    s->data_enable = (int)((config[WORD_CTRL] >> 4) & 1u);
    s->aiding = config[WORD_AIDING];
    s->tong = config[WORD_TONG];
    s->tong_threshold = config[WORD_TONG_THRESHOLD];
    s->bump_limit = config[WORD_BUMP] & 0xFFu;

    s->mode = (int)((config[WORD_CTRL] >> 7) & 3u);
    s->mode_epoch = words[2] - 1u;

    s->v = (int64_t)carrier_rate * 65536;
    s->c = saturate_bits((int64_t)code_rate * 65536 - aiding_product(s->aiding, carrier_rate), 48);
    s->m = PHASE_LOCK_START;
    s->k = s->tong & 0xFFu;
    s->d_ve = (int16_t)(config[WORD_TAPS_EARLY] & 0xFFFFu);
    s->d_vl = (int16_t)(config[WORD_TAPS_LATE] >> 16);
    s->b = (config[WORD_CTRL] >> 16) & 15u;
}

static void status_apply(kgl_state_t *s, const uint32_t *words, unsigned argument)
{
    unsigned opcode = (words[0] >> 24) & 15u;
    uint32_t low = words[3];
    uint32_t high = words[4];

    switch (opcode) {
    case CMD_CARRIER_RATE:
        s->v = (int64_t)(int32_t)low * 65536;
        s->a = 0;
        s->carrier_command_valid = 1;
        s->carrier_command_epoch = words[2];
        break;
    case CMD_CODE_RATE:
        s->c = saturate_bits((int64_t)low * 65536 - aiding_product(s->aiding, floor_shift(s->v, 16)),
                             48);
        s->code_command_valid = 1;
        s->code_command_epoch = words[2];
        break;
    case CMD_TAP_OFFSETS:
        s->d_ve = (int16_t)(low & 0xFFFFu);
        s->d_vl = (int16_t)(high >> 16);
        break;
    case CMD_BANDWIDTH:
        s->b = low & 15u;
        break;
    case CMD_LOOP_MODE:
        s->command_mode_valid = 1;
        s->command_mode_epoch = words[2];
        s->command_mode = (int)(argument & 3u);
        break;
    default:
        break;
    }
}

static double wrap_cycles(double cycles, double span)
{
    return cycles - span * floor(cycles / span + 0.5);
}

static void tong_count(kgl_state_t *s, uint32_t epoch, uint64_t prompt, kgl_update_t *update)
{
    unsigned initial = s->tong & 0xFFu;
    unsigned detection = (s->tong >> 8) & 0xFFu;

    if (s->detected || (s->h_valid && (int32_t)(epoch - s->h) < 0))
        return;
    if (prompt > s->tong_threshold) {
        if (s->k < COUNT_MAX)
            s->k++;
    } else if (s->k > 0) {
        s->k--;
    }
    if (s->k >= detection) {
        s->detected = 1;
        update->to_tracking = 1;
    } else if (s->k == 0) {
        update->slew_valid = 1;
        update->slew = (int16_t)(s->tong >> 16);
        s->k = initial;
        s->h = epoch + 2u;
        s->h_valid = 1;
    }
}

static void bump_monitor(kgl_state_t *s, uint32_t epoch, const uint64_t *magnitude,
                         kgl_update_t *update)
{
    if (s->bump_limit == 0 || (s->h_valid && (int32_t)(epoch - s->h) < 0))
        return;
    if (magnitude[TAP_VE] > magnitude[TAP_P]) {
        if (s->be < COUNT_MAX)
            s->be++;
    } else if (s->be > 0) {
        s->be--;
    }
    if (magnitude[TAP_VL] > magnitude[TAP_P]) {
        if (s->bl < COUNT_MAX)
            s->bl++;
    } else if (s->bl > 0) {
        s->bl--;
    }
    if (s->be >= s->bump_limit) {
        update->slew_valid = 1;
        update->slew = s->d_ve;
    } else if (s->bl >= s->bump_limit) {
        update->slew_valid = 1;
        update->slew = s->d_vl;
    }
    if (update->slew_valid) {
        s->be = 0;
        s->bl = 0;
        s->h = epoch + 2u;
        s->h_valid = 1;
    }
}

/* Moment estimate over 32 dumps, with the same window in double precision */
static void cn0_window(kgl_state_t *s, const uint32_t *entry, uint64_t prompt, double prompt_double,
                       uint32_t count, int record)
{
    uint64_t q;
    int64_t difference;

    if (s->wc == 0) {
        int g = bit_length(prompt) - 8;
        s->g = g > 0 ? (unsigned)g : 0;
        s->dm2 = 0.0;
        s->dm4 = 0.0;
    }
    q = s->g > 0 ? (prompt + (1ULL << (s->g - 1))) >> s->g : prompt;
    if (q > CN0_Q_MAX)
        q = CN0_Q_MAX;
    s->s2 += q * q;
    s->s4 += q * q * q * q;
    s->wc++;
    s->dm2 += prompt_double * prompt_double;
    s->dm4 += prompt_double * prompt_double * prompt_double * prompt_double;
    if (s->wc < CN0_WINDOW)
        return;

    difference = 2 * (int64_t)(s->s2 * s->s2) - CN0_WINDOW * (int64_t)s->s4;
    if (difference <= 0) {
        s->cn0 = 0;
    } else {
        uint64_t r = square_root((uint64_t)difference);
        uint64_t n = s->s2 - r;
        if (n == 0) {
            s->cn0 = 255;
        } else {
            int64_t c = log_value(r) - log_value(n) + band_log_rate[s->band] - log_value(count ? count : 1);
            s->cn0 = (unsigned)clamp64(floor_shift(CN0_SCALE * c + 32768, 16), 0, 255);
        }
    }
    s->cn0_lock = s->cn0 >= ((entry[BW_CN0] >> 24) & 0xFFu);
    if (s->cn0 < (entry[BW_CN0] & 0xFFu))
        s->b = (entry[BW_CN0] >> 16) & 15u;
    else if (s->cn0 > ((entry[BW_CN0] >> 8) & 0xFFu))
        s->b = (entry[BW_CN0] >> 20) & 15u;

    if (record && s->channel >= 0 && s->channel < KGL_CHANNELS_MAX) {
        double m2 = s->dm2 / CN0_WINDOW;
        double m4 = s->dm4 / CN0_WINDOW;
        double signal = 2.0 * m2 * m2 - m4;
        cn0_figure_t *figure = &loop.cn0[s->channel];

        figure->valid = 1;
        figure->estimate = s->cn0;
        if (signal <= 0.0) {
            figure->estimate_double = 0.0;
        } else {
            signal = sqrt(signal);
            figure->estimate_double = m2 - signal > 0.0
                ? 10.0 * log10(signal / (m2 - signal) * band_rate_hz[s->band] / (count ? count : 1))
                : 255.0;
        }
    }
    s->wc = 0;
    s->s2 = 0;
    s->s4 = 0;
}

/* One step of the loop filters in double precision, from the state before
 * the step and the unrounded discriminators, against the rates of the step */
static void filter_double(const kgl_state_t *s, const uint32_t *entry, int64_t a_before,
                          int64_t v_before, int64_t c_before, double phase, double dll,
                          int64_t carrier, int64_t code)
{
    double span = s->data_enable ? 1.0 : 0.5;
    double phi = wrap_cycles(phase, span) * 65536.0;
    double f = s->dp_valid ? wrap_cycles(phase - s->dp, span) * 65536.0 : 0.0;
    double d = dll * 32768.0;
    double scale = band_rate_hz[s->band] / 4294967296.0;
    double a;
    double v;
    double c;
    double carrier_double;
    double code_double;
    double error;

    a = (double)a_before + coefficient_double(entry[BW_K3]) * phi + coefficient_double(entry[BW_F2]) * f;
    v = (double)v_before + a + coefficient_double(entry[BW_K2]) * phi + coefficient_double(entry[BW_F1]) * f;
    carrier_double = (v + coefficient_double(entry[BW_K1]) * phi) / 65536.0;
    c = (double)c_before - coefficient_double(entry[BW_D2]) * d;
    code_double = (c - coefficient_double(entry[BW_D1]) * d + (double)s->aiding * carrier_double / 65536.0) /
                  65536.0;

    /* Clamped rates are left out */
    error = fabs((double)carrier - carrier_double) * scale;
    if (fabs(carrier_double) < 2147483647.0 && error > loop.carrier_error_worst)
        loop.carrier_error_worst = error;
    error = fabs((double)code - code_double) * scale;
    if (code_double > 0.0 && code_double < (double)band_max_rate[s->band] && error > loop.code_error_worst)
        loop.code_error_worst = error;
}

static void dump_process(kgl_state_t *s, uint32_t *words, int record)
{
    uint32_t epoch = words[1];
    uint32_t count = words[2] & 0xFFFFFFu;
    const uint32_t *entry = loop.table[s->b & 15u];
    uint64_t magnitude[TAPS];
    double magnitude_double[TAPS];
    double phase_double;
    double dll_double;
    kgl_update_t update;
    int phase4 = 0;
    int phi;
    int f;
    int dll;
    int mode;
    int t;

    s->band = (int)((words[0] >> 4) & 3u);
    if (s->band >= BANDS)
        s->band = 0;
    mode = mode_resolve(s, epoch);
    pending_drop(s, epoch);

    /* Mode entry */
    if (!s->dump_seen || mode != s->dump_mode) {
        if (mode == KGL_MODE_TRACKING) {
            s->a = 0;
            s->be = 0;
            s->bl = 0;
        } else if (mode == KGL_MODE_TONG) {
            s->k = s->tong & 0xFFu;
            s->detected = 0;
        }
    }
    s->dump_seen = 1;
    s->dump_mode = mode;

    /* Discriminators */
    for (t = 0; t < TAPS; t++) {
        int32_t i = (int32_t)words[4 + 2 * t];
        int32_t q = (int32_t)words[5 + 2 * t];
        int phase = cordic_vector(i, q, &magnitude[t]);
        if (t == TAP_P)
            phase4 = phase;
        magnitude_double[t] = hypot((double)i, (double)q);
    }
    if (s->data_enable) {
        phi = phase4;
        f = s->p_valid ? (int)wrap_bits(phase4 - s->p, 16) : 0;
    } else {
        phi = (int)wrap_bits(phase4, 15);
        f = s->p_valid ? (int)wrap_bits(phase4 - s->p, 15) : 0;
    }
    dll = cordic_linear((int64_t)magnitude[TAP_E] - (int64_t)magnitude[TAP_L],
                        magnitude[TAP_E] + magnitude[TAP_L]);

    /* The same in double precision */
    phase_double = atan2((double)(int32_t)words[9], (double)(int32_t)words[8]) / TWO_PI;
    if (record && (words[8] | words[9])) {
        double error = fabs(wrap_cycles(phase4 / 65536.0 - phase_double, 1.0));
        if (error > loop.phase_error_worst)
            loop.phase_error_worst = error;
    }
    dll_double = magnitude_double[TAP_E] + magnitude_double[TAP_L] > 0.0
        ? (magnitude_double[TAP_E] - magnitude_double[TAP_L]) /
              (magnitude_double[TAP_E] + magnitude_double[TAP_L])
        : 0.0;

    memset(&update, 0, sizeof(update));
    update.epoch = epoch + 2u;

    if (mode == KGL_MODE_TRACKING) {
        int64_t a_before = s->a;
        int64_t v_before = s->v;
        int64_t c_before = s->c;
        int64_t sums[3];
        int64_t o;
        int64_t u;
        int64_t carrier;
        int64_t code;

        /* Carrier and code filters. The accumulators saturate, o and u are
         * exact. */
        sums[0] = s->a + coefficient(entry[BW_K3], phi) + coefficient(entry[BW_F2], f);
        s->a = saturate_bits(sums[0], 48);
        sums[1] = s->v + s->a + coefficient(entry[BW_K2], phi) + coefficient(entry[BW_F1], f);
        s->v = saturate_bits(sums[1], 48);
        o = s->v + coefficient(entry[BW_K1], phi);
        carrier = clamp64(floor_shift(o + 32768, 16), -2147483648LL, 2147483647LL);
        sums[2] = s->c - coefficient(entry[BW_D2], dll);
        s->c = saturate_bits(sums[2], 48);
        u = s->c - coefficient(entry[BW_D1], dll) + aiding_product(s->aiding, carrier);
        code = clamp64(floor_shift(u + 32768, 16), 0, band_max_rate[s->band]);
        update.rates = 1;
        update.carrier_rate = (int32_t)carrier;
        update.code_rate = (uint32_t)code;
        if (record) {
            loop.clamps[0] += carrier != floor_shift(o + 32768, 16);
            loop.clamps[1] += code == band_max_rate[s->band] && code != floor_shift(u + 32768, 16);
            loop.clamps[2] += code == 0 && floor_shift(u + 32768, 16) < 0;
            loop.saturations[0] += sums[0] != s->a;
            loop.saturations[1] += sums[1] != s->v;
            loop.saturations[2] += sums[2] != s->c;
            if (s->c == C_LIMIT) {
                const int64_t terms[4] = {s->c, -coefficient(entry[BW_D1], dll),
                                          aiding_product(s->aiding, carrier), 32768};
                int64_t high = 0;
                int64_t low = 0;
                int64_t without;
                int t;

                /* The code rate as it would be with the carries out of the
                 * low parts dropped */
                for (t = 0; t < 4; t++) {
                    int64_t part = (int64_t)((uint64_t)terms[t] & (CARRY_LOW - 1));
                    low += part;
                    high += terms[t] - part;
                }
                without = clamp64(floor_shift(high + (int64_t)((uint64_t)low & (CARRY_LOW - 1)), 16),
                                  0, band_max_rate[s->band]);
                loop.code_limit_updates++;
                loop.code_low_carries += without != code;
            }
        }

        if (record)
            filter_double(s, entry, a_before, v_before, c_before, phase_double, dll_double,
                          carrier, code);
        bump_monitor(s, epoch, magnitude, &update);
    } else if (mode == KGL_MODE_TONG) {
        tong_count(s, epoch, magnitude[TAP_P], &update);
    }
    s->p = phase4;
    s->p_valid = 1;
    s->dp = phase_double;
    s->dp_valid = 1;

    if (mode == KGL_MODE_TRACKING || mode == KGL_MODE_TONG) {
        kgl_update_t *slot = pending_new(s, update.epoch);
        *slot = update;
        slot->valid = 1;
    }

    /* Lock detectors and C/N0, on the entry held before the dump */
    s->m = (unsigned)((int64_t)s->m + floor_shift((int64_t)(phi < 0 ? -phi : phi) - (int64_t)s->m, 4));
    s->phase_lock = s->m < 64u * ((entry[BW_K1] >> 24) & 0xFFu);
    cn0_window(s, entry, magnitude[TAP_P], magnitude_double[TAP_P], count, record);

    words[0] = (words[0] & ~(KGL_FLAG_PHASE_LOCK << 16)) |
               (s->phase_lock ? KGL_FLAG_PHASE_LOCK << 16 : 0u);

    if (record && s->channel >= 0 && s->channel < KGL_CHANNELS_MAX) {
        history_t *figure = &loop.history[s->channel][epoch % HISTORY];
        figure->valid = 1;
        figure->epoch = epoch;
        figure->state = state_word(s);
        figure->mode = mode;
        figure->phase = phase4;
        figure->dll = dll;
        figure->prompt = magnitude[TAP_P];
        figure->update = update;
        figure->update.valid = mode == KGL_MODE_TRACKING || mode == KGL_MODE_TONG;
    }
}

static void record_process(kgl_state_t *s, const uint32_t *config, uint32_t *words,
                           unsigned argument, int record)
{
    int kind = (int)(words[0] & 15u);

    model_init();
    switch (kind) {
    case KIND_STATUS:
        if (((words[0] >> 16) & 0xFFu) != STATUS_APPLIED)
            return;
        if (((words[0] >> 24) & 15u) == CMD_START)
            start_set_up(s, config, words);
        else if (s->set_up)
            status_apply(s, words, argument);
        break;
    case KIND_STOP:
        s->phase_lock = 0;
        s->cn0_lock = 0;
        break;
    case KIND_DUMP:
        if (s->set_up)
            dump_process(s, words, record);
        break;
    default:
        break;
    }
}

/* ==========================================================================
 * Set-up entry points
 * ========================================================================== */

void kgl_reset(void)
{
    model_init();
    memset(loop.table, 0, sizeof(loop.table));
    memset(loop.stream, 0, sizeof(loop.stream));
    memset(loop.stream_config, 0, sizeof(loop.stream_config));
    memset(loop.stream_argument, 0, sizeof(loop.stream_argument));
    memset(loop.history, 0, sizeof(loop.history));
    memset(loop.cn0, 0, sizeof(loop.cn0));
    loop.phase_error_worst = 0.0;
    loop.carrier_error_worst = 0.0;
    loop.code_error_worst = 0.0;
    memset(loop.clamps, 0, sizeof(loop.clamps));
    memset(loop.saturations, 0, sizeof(loop.saturations));
    loop.code_limit_updates = 0;
    loop.code_low_carries = 0;
}

void kgl_bw_write(int entry, int word, unsigned value)
{
    model_init();
    loop.table[entry & 15][word & 7] = value;
}

unsigned kgl_bw_read(int entry, int word)
{
    model_init();
    return loop.table[entry & 15][word & 7];
}

/* ==========================================================================
 * CORDIC entry points
 * ========================================================================== */

int kgl_cordic_vector(int x, int y, long long *magnitude)
{
    uint64_t value;
    int phase;

    model_init();
    phase = cordic_vector((int32_t)x, (int32_t)y, &value);
    *magnitude = (long long)value;
    return phase;
}

int kgl_cordic_linear(long long y, long long x)
{
    model_init();
    return cordic_linear(y, (uint64_t)x);
}

/* ==========================================================================
 * Channel model hooks
 * ========================================================================== */

void kgl_record(kgl_state_t *state, const uint32_t *config, uint32_t *words,
                unsigned argument)
{
    record_process(state, config, words, argument, 1);
}

unsigned kgl_boundary(kgl_state_t *state, uint32_t epoch, int *have_code_rate,
                      uint32_t *code_rate, int *have_carrier_rate,
                      uint32_t *carrier_rate, int *have_slew, uint32_t *slew)
{
    kgl_update_t *update;
    unsigned flags = 0;
    int carrier_held;
    int code_held;
    int mode;

    model_init();
    if (!state->set_up)
        return 0;
    mode = mode_resolve(state, epoch);
    update = pending_find(state, epoch);
    if (!update)
        return 0;

    /* A rate command applied at the epoch before keeps its type's loop
     * rate out of this one, because that loop rate was worked out before
     * the command reached the loop state. */
    carrier_held = state->carrier_command_valid && state->carrier_command_epoch + 1u == epoch;
    code_held = state->code_command_valid && state->code_command_epoch + 1u == epoch;

    if (mode == KGL_MODE_TRACKING || mode == KGL_MODE_TONG) {
        if (update->rates && !*have_code_rate && !code_held) {
            *have_code_rate = 1;
            *code_rate = update->code_rate;
            flags |= KGL_FLAG_LOOP;
        }
        if (update->rates && !*have_carrier_rate && !carrier_held) {
            *have_carrier_rate = 1;
            *carrier_rate = (uint32_t)update->carrier_rate;
            flags |= KGL_FLAG_LOOP;
        }
        if (update->slew_valid && !*have_slew) {
            *have_slew = 1;
            *slew = (uint32_t)update->slew;
        }
    }
    update->valid = 0;
    return flags;
}

/* ==========================================================================
 * Stream entry points
 * ========================================================================== */

void kgl_stream_config(int channel, int word, unsigned value)
{
    model_init();
    if (channel < 0 || channel >= KGL_CHANNELS_MAX || word < 0 || word >= CONFIG_WORDS)
        return;
    loop.stream_config[channel][word] = value;
}

void kgl_stream_command(int channel, int opcode, int argument, int tag)
{
    model_init();
    if (channel < 0 || channel >= KGL_CHANNELS_MAX)
        return;
    if (opcode == CMD_LOOP_MODE)
        loop.stream_argument[channel][tag & 0xFF] = argument & 3;
}

int kgl_stream_record(const unsigned *words16)
{
    uint32_t words[KGL_RECORD_WORDS];
    int channel = (int)((words16[0] >> 6) & 127u);
    int kind = (int)(words16[0] & 15u);
    unsigned argument = 0;

    model_init();
    memcpy(words, words16, sizeof(words));
    if (kind == KIND_STATUS)
        argument = (unsigned)loop.stream_argument[channel][words[1] & 0xFFu];
    record_process(&loop.stream[channel], loop.stream_config[channel], words, argument, 0);
    if (kind != KIND_DUMP)
        return -1;
    return (words[0] >> 21) & 1u;
}

unsigned kgl_stream_state(int channel)
{
    model_init();
    if (channel < 0 || channel >= KGL_CHANNELS_MAX)
        return 0;
    return state_word(&loop.stream[channel]);
}

/* ==========================================================================
 * Figures
 * ========================================================================== */

static const history_t *history_find(int channel, unsigned epoch)
{
    const history_t *entry;

    model_init();
    if (channel < 0 || channel >= KGL_CHANNELS_MAX)
        return NULL;
    entry = &loop.history[channel][epoch % HISTORY];
    return entry->valid && entry->epoch == epoch ? entry : NULL;
}

int kgl_state_after(int channel, unsigned epoch, unsigned *state)
{
    const history_t *entry = history_find(channel, epoch);

    *state = entry ? entry->state : 0;
    return entry != NULL;
}

int kgl_dump_figures(int channel, unsigned epoch, int *mode, int *phase, int *dll,
                     long long *prompt, int *rates, int *carrier_rate,
                     unsigned *code_rate, int *slew_valid, int *slew)
{
    const history_t *entry = history_find(channel, epoch);

    if (!entry)
        return 0;
    *mode = entry->mode;
    *phase = entry->phase;
    *dll = entry->dll;
    *prompt = (long long)entry->prompt;
    *rates = entry->update.rates;
    *carrier_rate = entry->update.carrier_rate;
    *code_rate = entry->update.code_rate;
    *slew_valid = entry->update.slew_valid;
    *slew = entry->update.slew;
    return 1;
}

int kgl_cn0_figures(int channel, int *estimate, double *estimate_double)
{
    model_init();
    if (channel < 0 || channel >= KGL_CHANNELS_MAX || !loop.cn0[channel].valid)
        return 0;
    *estimate = (int)loop.cn0[channel].estimate;
    *estimate_double = loop.cn0[channel].estimate_double;
    return 1;
}

double kgl_phase_error_worst(void)
{
    return loop.phase_error_worst;
}

void kgl_rate_error_worst(double *carrier_hz, double *code_hz)
{
    *carrier_hz = loop.carrier_error_worst;
    *code_hz = loop.code_error_worst;
}

void kgl_clamp_counts(int *carrier, int *code_high, int *code_low)
{
    *carrier = loop.clamps[0];
    *code_high = loop.clamps[1];
    *code_low = loop.clamps[2];
}

void kgl_saturation_counts(int *a, int *v, int *c)
{
    *a = loop.saturations[0];
    *v = loop.saturations[1];
    *c = loop.saturations[2];
}

void kgl_code_carry_counts(int *at_limit, int *carries)
{
    *at_limit = loop.code_limit_updates;
    *carries = loop.code_low_carries;
}
