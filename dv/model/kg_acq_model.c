/* ==========================================================================
 * kg_acq_model.c : acquisition engine reference model
 * ========================================================================== */

#include "kg_acq_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define BANDS          3
#define LOG2_MIN       10
#define LOG2_MAX       14
#define CACHE_MAX      (2 * KGA_POINTS_MAX)
#define CODEMEM_WORDS  4096
#define CODEMEM_BITS   (CODEMEM_WORDS * 128)
#define HISTORY_LOG2   20
#define HISTORY        (1 << HISTORY_LOG2)
#define BLOCK_SAMPLES  1024
#define RECORDS_MAX    80
#define STAGES_MAX     8

#define TRIG_STEPS     64
#define TRIG_AMPL      127.0
#define TWIDDLE_POINTS 16384
#define TWIDDLE_ONE    16384.0
#define TWIDDLE_SHIFT  14
#define DATA_MAX       32767
#define LEVEL_TARGET   13
#define SHIFT_MAX      2
#define PRODUCT_SHIFT  8
#define CACHE_LIMIT    127
#define CACHE_BITS     7
#define REPLICA_SCALE_BITS 12
#define LEVEL_IN_MAX   7
#define DECIM_ONE      65536u
#define DECIM_LIMIT    (1u << 24)
#define LENGTH_MASK    0x1FFFFu
#define SNAPSHOT_RECORD 256
#define BEAT_SAMPLES   16

static const int band_decimation[BANDS] = {4, 8, 2};

/* ==========================================================================
 * Helpers
 * ========================================================================== */

static int64_t shift_floor(int64_t value, int bits)
{
    if (value >= 0)
        return value >> bits;
    return -((-value - 1) >> bits) - 1;
}

static int bit_length(uint64_t value)
{
    int bits = 0;

    while (value) {
        bits++;
        value >>= 1;
    }
    return bits;
}

static int reverse_bits(int value, int bits)
{
    int result = 0;
    int k;

    for (k = 0; k < bits; k++)
        result |= ((value >> k) & 1) << (bits - 1 - k);
    return result;
}

static int sign4(int nibble)
{
    nibble &= 15;
    return nibble >= 8 ? nibble - 16 : nibble;
}

static void set_field(unsigned *words, int lsb, int width, uint64_t value)
{
    int bit;

    for (bit = 0; bit < width; bit++) {
        const int position = lsb + bit;
        const unsigned mask = 1u << (position & 31);

        if ((value >> bit) & 1u)
            words[position >> 5] |= mask;
        else
            words[position >> 5] &= ~mask;
    }
}

/* ==========================================================================
 * State
 * ========================================================================== */

typedef struct {
    int32_t i;
    int32_t q;
} point_t;

typedef struct {
    int lambda[STAGES_MAX];
    int log2;
    int stages;
    int shifts[STAGES_MAX];
} transform_t;

typedef struct {
    unsigned peak;
    unsigned second;
    unsigned floor_value;
    int      exponent;
    int      phase;
    int      saturated;
} bin_t;

typedef struct {
    /* latched settings */
    int                job;
    int                bin_records;
    int                source;
    int                raw_l5;
    int                log2;
    int                blocks;
    int                bins;
    uint32_t           mixer;
    uint32_t           decim;
    unsigned           length;
    int                slot;
    int                window;
    uint64_t           address;
    uint32_t           code[KGA_CODE_WORDS];
    uint32_t           doppler[KGA_DOPPLER_LIST];
} settings_t;

static struct {
    int                ready;
    int                points;
    int                log2_points;
    int                snapshot_size;
    int                trig_cos[TRIG_STEPS];
    int                trig_sin[TRIG_STEPS];
    int                twiddle_cos[TWIDDLE_POINTS];
    int                twiddle_sin[TWIDDLE_POINTS];

    /* registers */
    uint32_t           ctrl;
    uint32_t           size;
    uint32_t           mixer;
    uint32_t           decim;
    uint32_t           length;
    uint32_t           cache;
    uint32_t           window;
    uint32_t           addr_lo;
    uint32_t           addr_hi;
    int                doppler_index;
    uint32_t           doppler[KGA_DOPPLER_LIST];
    uint32_t           code[KGA_CODE_WORDS];

    /* memories */
    uint8_t            snapshot[KGA_SNAPSHOT_MAX];
    uint64_t           first;
    int8_t             cache_i[CACHE_MAX];
    int8_t             cache_q[CACHE_MAX];
    int                slot_valid[KGA_SLOTS];
    int                slot_size[KGA_SLOTS];
    int                slot_exponent[KGA_SLOTS];
    uint32_t           codemem[CODEMEM_WORDS][4];

    /* job */
    int                busy;
    int                job_number;
    int                own_status;
    int                checked;
    settings_t         set;
    transform_t        forward;
    transform_t        inverse;
    int                last_inverse;
    int                bins_done;
    bin_t              bin[KGA_DOPPLER_LIST];
    int                best;
    int                any_saturated;
    unsigned           load_beats;

    /* records */
    unsigned           records[RECORDS_MAX][KGA_RECORD_WORDS];
    int                record_head;
    int                record_count;

    int                errors;
} acq;

/* Sample histories are large, so they live outside the main state. */
static int8_t   band_i[BANDS][HISTORY];
static int8_t   band_q[BANDS][HISTORY];
static uint64_t band_tag[BANDS][HISTORY];
static uint8_t  band_have[BANDS];
static uint8_t  raw_codes[HISTORY][3];
static uint64_t raw_tag[HISTORY];
static uint8_t  raw_have;

static void error(const char *format, ...)
{
    va_list arguments;

    acq.errors++;
    fprintf(stderr, "kg_acq_model: ");
    va_start(arguments, format);
    vfprintf(stderr, format, arguments);
    va_end(arguments);
    fprintf(stderr, "\n");
}

static void tables(void)
{
    const double pi = 3.14159265358979323846;
    int k;

    if (acq.ready)
        return;
    for (k = 0; k < TRIG_STEPS; k++) {
        acq.trig_cos[k] = (int)lround(TRIG_AMPL * cos(2.0 * pi * k / TRIG_STEPS));
        acq.trig_sin[k] = (int)lround(TRIG_AMPL * sin(2.0 * pi * k / TRIG_STEPS));
    }
    for (k = 0; k < TWIDDLE_POINTS; k++) {
        acq.twiddle_cos[k] = (int)lround(TWIDDLE_ONE * cos(2.0 * pi * k / TWIDDLE_POINTS));
        acq.twiddle_sin[k] = (int)lround(TWIDDLE_ONE * sin(2.0 * pi * k / TWIDDLE_POINTS));
    }
    if ((int64_t)-3 >> 1 != -2)
        error("the compiler does not shift signed values arithmetically");
    acq.ready = 1;
    if (acq.points == 0) {
        acq.points = KGA_POINTS_MAX;
        acq.log2_points = LOG2_MAX;
        acq.snapshot_size = 4 * KGA_POINTS_MAX;
    }
}

/* ==========================================================================
 * Set-up and registers
 * ========================================================================== */

void kgm_acq_reset(int points)
{
    tables();
    if (points < 4096 || points > KGA_POINTS_MAX || (points & (points - 1))) {
        error("FFT_MAX_POINTS %d out of range", points);
        points = KGA_POINTS_MAX;
    }
    acq.points = points;
    acq.log2_points = bit_length((uint64_t)points) - 1;
    acq.snapshot_size = 4 * points;

    acq.ctrl = 0;
    acq.size = 0;
    acq.mixer = 0;
    acq.decim = 0;
    acq.length = 0;
    acq.cache = 0;
    acq.window = 0;
    acq.addr_lo = 0;
    acq.addr_hi = 0;
    acq.doppler_index = 0;
    memset(acq.doppler, 0, sizeof(acq.doppler));
    memset(acq.code, 0, sizeof(acq.code));

    acq.first = 0;
    memset(acq.slot_valid, 0, sizeof(acq.slot_valid));
    acq.busy = 0;
    acq.job_number = 0;
    acq.own_status = 0;
    acq.record_head = 0;
    acq.record_count = 0;
    acq.bins_done = 0;
}

void kgm_acq_codemem_write(int word, unsigned w0, unsigned w1, unsigned w2, unsigned w3)
{
    if (word < 0 || word >= CODEMEM_WORDS) {
        error("code-memory word %d out of range", word);
        return;
    }
    acq.codemem[word][0] = w0;
    acq.codemem[word][1] = w1;
    acq.codemem[word][2] = w2;
    acq.codemem[word][3] = w3;
}

static void start_job(void);

int kgm_acq_write(unsigned address, unsigned value)
{
    tables();
    if (address == KGA_REG_CTRL) {
        /* START and ABORT read 0, the other fields apply to the next job */
        acq.ctrl = value & 0x774u;
        if ((value & 1u) && !acq.busy) {
            start_job();
            return 1;
        }
        return 0;
    }
    if (acq.busy)
        return 0;

    if (address >= KGA_REG_CODE && address < KGA_REG_CODE + 4 * KGA_CODE_WORDS) {
        acq.code[(address - KGA_REG_CODE) >> 2] = value;
        return 0;
    }
    switch (address) {
    case KGA_REG_SIZE:
        acq.size = value & 0x003F0F0Fu;
        break;
    case KGA_REG_MIXER:
        acq.mixer = value;
        break;
    case KGA_REG_DECIM:
        acq.decim = value;
        break;
    case KGA_REG_LENGTH:
        acq.length = value & LENGTH_MASK;
        break;
    case KGA_REG_CACHE:
        acq.cache = value & 0xFu;
        break;
    case KGA_REG_WINDOW:
        acq.window = value & 0x3FFFu;
        break;
    case KGA_REG_ADDR_LO:
        acq.addr_lo = value;
        break;
    case KGA_REG_ADDR_HI:
        acq.addr_hi = value & 0xFFu;
        break;
    case KGA_REG_DOPPLER_INDEX:
        acq.doppler_index = (int)(value & 0x3Fu);
        break;
    case KGA_REG_DOPPLER_DATA:
        acq.doppler[acq.doppler_index] = value;
        acq.doppler_index = (acq.doppler_index + 1) & 0x3F;
        break;
    default:
        break;
    }
    return 0;
}

unsigned kgm_acq_read(unsigned address)
{
    unsigned value;

    tables();
    if (address >= KGA_REG_CODE && address < KGA_REG_CODE + 4 * KGA_CODE_WORDS)
        return acq.code[(address - KGA_REG_CODE) >> 2];
    switch (address) {
    case KGA_REG_CTRL:
        return acq.ctrl;
    case KGA_REG_SIZE:
        return acq.size;
    case KGA_REG_MIXER:
        return acq.mixer;
    case KGA_REG_DECIM:
        return acq.decim;
    case KGA_REG_LENGTH:
        return acq.length;
    case KGA_REG_CACHE:
        return acq.cache;
    case KGA_REG_WINDOW:
        return acq.window;
    case KGA_REG_ADDR_LO:
        return acq.addr_lo;
    case KGA_REG_ADDR_HI:
        return acq.addr_hi;
    case KGA_REG_DOPPLER_INDEX:
        return (unsigned)acq.doppler_index;
    case KGA_REG_DOPPLER_DATA:
        value = acq.doppler[acq.doppler_index];
        if (!acq.busy)
            acq.doppler_index = (acq.doppler_index + 1) & 0x3F;
        return value;
    default:
        return 0;
    }
}

/* ==========================================================================
 * Histories
 * ========================================================================== */

void kgm_acq_band_sample(int band, unsigned long long index, int i, int q)
{
    const int slot = (int)(index & (HISTORY - 1));

    if (band < 0 || band >= BANDS) {
        error("band %d out of range", band);
        return;
    }
    band_i[band][slot] = (int8_t)i;
    band_q[band][slot] = (int8_t)q;
    band_tag[band][slot] = index;
    band_have[band] = 1;
}

void kgm_acq_raw_sample(unsigned long long count, int code_i, int code_q, int code_l5)
{
    const int slot = (int)(count & (HISTORY - 1));

    raw_codes[slot][0] = (uint8_t)(code_i & 15);
    raw_codes[slot][1] = (uint8_t)(code_q & 15);
    raw_codes[slot][2] = (uint8_t)(code_l5 & 15);
    raw_tag[slot] = count;
    raw_have = 1;
}

/* Input sample m of a capture as levels, and its direct snapshot byte.
 * Returns 0 when the sample is not in the history. */
static int capture_input(uint64_t first_input, uint64_t m, int *x_i, int *x_q, uint8_t *direct)
{
    const settings_t *set = &acq.set;
    const uint64_t index = first_input + m;
    const int slot = (int)(index & (HISTORY - 1));

    if (set->source < BANDS) {
        if (!band_have[set->source] || band_tag[set->source][slot] != index)
            return 0;
        *x_i = band_i[set->source][slot];
        *x_q = band_q[set->source][slot];
        *direct = (uint8_t)(((*x_q & 15) << 4) | (*x_i & 15));
        return 1;
    }
    if (!raw_have || raw_tag[slot] != index)
        return 0;
    if (set->raw_l5) {
        *x_i = 2 * raw_codes[slot][2] - 15;
        *x_q = 0;
        *direct = raw_codes[slot][2];
    } else {
        *x_i = 2 * raw_codes[slot][0] - 15;
        *x_q = 2 * raw_codes[slot][1] - 15;
        *direct = (uint8_t)((raw_codes[slot][1] << 4) | raw_codes[slot][0]);
    }
    return 1;
}

/* ==========================================================================
 * Transform
 * ========================================================================== */

static int saturated;

/* Floor division by 2^bits. The compilers the model is built with shift
 * signed values arithmetically, which tables() checks once. */
static inline int64_t floor_shift(int64_t value, int bits)
{
    return value >> bits;
}

static inline int32_t sat(int64_t value)
{
    if (value > DATA_MAX) {
        saturated = 1;
        return DATA_MAX;
    }
    if (value < -DATA_MAX) {
        saturated = 1;
        return -DATA_MAX;
    }
    return (int32_t)value;
}

/* Rounding to nearest, ties to even */
static inline int32_t shift_round(int32_t value, int s)
{
    const int64_t bit = ((uint32_t)value >> s) & 1u;

    return sat(floor_shift((int64_t)value + (1 << (s - 1)) - 1 + bit, s));
}

static inline void twiddle(point_t *point, int m, int inverse)
{
    const int64_t c = acq.twiddle_cos[m];
    const int64_t s = inverse ? -acq.twiddle_sin[m] : acq.twiddle_sin[m];
    const int64_t i = point->i;
    const int64_t q = point->q;
    const int64_t half = 1 << (TWIDDLE_SHIFT - 1);

    point->i = sat(floor_shift(i * c + q * s + half, TWIDDLE_SHIFT));
    point->q = sat(floor_shift(q * c - i * s + half, TWIDDLE_SHIFT));
}

static inline void butterfly(point_t *a, point_t *b)
{
    const point_t x = *a;
    const point_t y = *b;

    a->i = sat((int64_t)x.i + y.i);
    a->q = sat((int64_t)x.q + y.q);
    b->i = sat((int64_t)x.i - y.i);
    b->q = sat((int64_t)x.q - y.q);
}

static void radix2(point_t *lane, int half, int stage)
{
    const int span = 1 << stage;
    int base;
    int p;

    for (base = 0; base < half; base += 2 * span)
        for (p = base; p < base + span; p++)
            butterfly(&lane[p], &lane[p + span]);
}

/* Rotation by -j (forward) or +j (inverse) of positions with bits 2g+1 and
 * 2g both set */
static void rotate(point_t *lane, int half, int g, int inverse)
{
    const int quarter = 1 << (2 * g);
    int base;
    int p;

    for (base = 3 * quarter; base < half; base += 4 * quarter) {
        for (p = base; p < base + quarter; p++) {
            const int32_t i = lane[p].i;
            const int32_t q = lane[p].q;

            lane[p].i = inverse ? -q : q;
            lane[p].q = inverse ? i : -i;
        }
    }
}

/* Twiddle m = n (h1 + 2 h0) 2^(12 - 2g) of each position; m = 0 leaves a
 * point unchanged */
static void pair_twiddles(point_t *lane, int half, int g, int inverse)
{
    const int quarter = 1 << (2 * g);
    const int unit = 1 << (12 - 2 * g);
    int base;
    int n;

    if (g == 0)
        return;
    for (base = 0; base < half; base += 4 * quarter) {
        int digit;

        for (digit = 1; digit < 4 && base + digit * quarter < half; digit++) {
            const int h0 = digit & 1;
            const int h1 = digit >> 1;
            const int factor = (h1 + 2 * h0) * unit;
            point_t *block = &lane[base + digit * quarter];

            for (n = 1; n < quarter; n++)
                twiddle(&block[n], n * factor, inverse);
        }
    }
}

/* Level of the points entering scaling stage j, the shift it takes, and
 * the shift applied to both lanes */
static int scale(transform_t *t, int j, int train, int exponent, point_t *a, point_t *b,
                 int half)
{
    uint32_t bits = 0;
    int level;
    int s;
    int p;

    for (p = 0; p < half; p++) {
        bits |= (uint32_t)(a[p].i ^ (a[p].i >> 31)) | (uint32_t)(a[p].q ^ (a[p].q >> 31)) |
                (uint32_t)(b[p].i ^ (b[p].i >> 31)) | (uint32_t)(b[p].q ^ (b[p].q >> 31));
    }
    level = bit_length(bits);

    if (train) {
        s = SHIFT_MAX;
    } else {
        s = t->lambda[j] - exponent - LEVEL_TARGET;
        if (s < 0)
            s = 0;
        if (s > SHIFT_MAX)
            s = SHIFT_MAX;
    }
    t->lambda[j] = level + exponent;
    t->shifts[j] = s;

    if (s > 0) {
        for (p = 0; p < half; p++) {
            a[p].i = shift_round(a[p].i, s);
            a[p].q = shift_round(a[p].q, s);
            b[p].i = shift_round(b[p].i, s);
            b[p].q = shift_round(b[p].q, s);
        }
    }
    return s;
}

static point_t lane_a[KGA_POINTS_MAX / 2];
static point_t lane_b[KGA_POINTS_MAX / 2];
static int reversed[KGA_POINTS_MAX / 2];
static int reversed_bits;

static void reverse_table(int bits)
{
    int p;

    if (reversed_bits == bits)
        return;
    for (p = 0; p < (1 << bits); p++)
        reversed[p] = reverse_bits(p, bits);
    reversed_bits = bits;
}

/* x in natural order in, X(k) by frequency out */
static int transform_forward(transform_t *t, int log2, int train, int exponent,
                             const point_t *x, point_t *out, int *flag)
{
    const int half = 1 << (log2 - 1);
    const int lane_bits = log2 - 1;
    const int pairs = log2 / 2;
    int g;
    int p;

    saturated = *flag;
    t->log2 = log2;
    t->stages = pairs + 1;
    reverse_table(lane_bits);
    for (p = 0; p < half; p++) {
        lane_a[p] = x[2 * p];
        lane_b[p] = x[2 * p + 1];
    }

    for (g = pairs - 1; g >= 0; g--) {
        point_t *lanes[2] = {lane_a, lane_b};
        int l;

        exponent += scale(t, pairs - 1 - g, train, exponent, lane_a, lane_b, half);
        for (l = 0; l < 2; l++) {
            if (2 * g + 1 < lane_bits)
                radix2(lanes[l], half, 2 * g + 1);
            rotate(lanes[l], half, g, 0);
            radix2(lanes[l], half, 2 * g);
            pair_twiddles(lanes[l], half, g, 0);
        }
    }

    exponent += scale(t, pairs, train, exponent, lane_a, lane_b, half);
    for (p = 0; p < half; p++) {
        const int k = reversed[p];
        point_t a = lane_a[p];
        point_t b = lane_b[p];

        twiddle(&b, k << (LOG2_MAX - log2), 0);
        butterfly(&a, &b);
        out[k] = a;
        out[k + half] = b;
    }
    *flag = saturated;
    return exponent;
}

/* Y(k) by frequency in, y(n) in natural order out */
static int transform_inverse(transform_t *t, int log2, int train, int exponent,
                             const point_t *y, point_t *out, int *flag)
{
    const int half = 1 << (log2 - 1);
    const int lane_bits = log2 - 1;
    const int pairs = log2 / 2;
    int g;
    int p;

    saturated = *flag;
    t->log2 = log2;
    t->stages = pairs + 1;
    reverse_table(lane_bits);
    for (p = 0; p < half; p++) {
        const int k = reversed[p];

        lane_a[p] = y[k];
        lane_b[p] = y[k + half];
    }

    exponent += scale(t, 0, train, exponent, lane_a, lane_b, half);
    for (p = 0; p < half; p++) {
        butterfly(&lane_a[p], &lane_b[p]);
        twiddle(&lane_b[p], reversed[p] << (LOG2_MAX - log2), 1);
    }

    for (g = 0; g < pairs; g++) {
        point_t *lanes[2] = {lane_a, lane_b};
        int l;

        exponent += scale(t, g + 1, train, exponent, lane_a, lane_b, half);
        for (l = 0; l < 2; l++) {
            pair_twiddles(lanes[l], half, g, 1);
            radix2(lanes[l], half, 2 * g);
            rotate(lanes[l], half, g, 1);
            if (2 * g + 1 < lane_bits)
                radix2(lanes[l], half, 2 * g + 1);
        }
    }

    for (p = 0; p < half; p++) {
        out[2 * p] = lane_a[p];
        out[2 * p + 1] = lane_b[p];
    }
    *flag = saturated;
    return exponent;
}

/* ==========================================================================
 * Transform access for the model checks
 * ========================================================================== */

static point_t check_in[KGA_POINTS_MAX];
static point_t check_out[KGA_POINTS_MAX];

void kgm_acq_fft_clear(int inverse)
{
    memset(inverse ? &acq.inverse : &acq.forward, 0, sizeof(transform_t));
}

int kgm_acq_fft(int inverse, int log2, int train, int exponent, const int *in_i,
                const int *in_q, int *out_i, int *out_q, int *saturated_out, int *shifts)
{
    transform_t *t = inverse ? &acq.inverse : &acq.forward;
    const int points = 1 << log2;
    int flag = 0;
    int result;
    int k;

    tables();
    if (log2 < LOG2_MIN || log2 > LOG2_MAX) {
        error("transform of 2^%d points", log2);
        return 0;
    }
    for (k = 0; k < points; k++) {
        check_in[k].i = in_i[k];
        check_in[k].q = in_q[k];
    }
    if (inverse)
        result = transform_inverse(t, log2, train, exponent, check_in, check_out, &flag);
    else
        result = transform_forward(t, log2, train, exponent, check_in, check_out, &flag);
    for (k = 0; k < points; k++) {
        out_i[k] = check_out[k].i;
        out_q[k] = check_out[k].q;
    }
    for (k = 0; k < STAGES_MAX; k++)
        shifts[k] = k < t->stages ? t->shifts[k] : 0;
    *saturated_out = flag;
    acq.last_inverse = inverse;
    return result;
}

/* Radix-2 stages after each rounding step, and the shifts of the scaling
 * stages after the one holding it */
void kgm_acq_fft_bounds(int inverse, double sigma, double *bound_rms, double *bound_max)
{
    const transform_t *t = inverse ? &acq.inverse : &acq.forward;
    const int lane_bits = t->log2 - 1;
    const int pairs = t->log2 / 2;
    double rms = 0.0;
    double largest = 0.0;
    int j;

    for (j = 0; j < t->stages; j++) {
        int after = 0;
        int shift_stages;
        int twiddle_stages = -1;
        int k;

        for (k = j + 1; k < t->stages; k++)
            after += t->shifts[k];

        if (!inverse && j < pairs) {
            const int g = pairs - 1 - j;

            shift_stages = (2 * g + 2 < lane_bits ? 2 * g + 2 : lane_bits) + 1;
            if (g >= 1)
                twiddle_stages = 2 * g + 1;
        } else if (!inverse) {
            shift_stages = 1;
            twiddle_stages = 1;
        } else if (j == 0) {
            shift_stages = 1 + lane_bits;
            twiddle_stages = lane_bits;
        } else {
            const int g = j - 1;

            shift_stages = lane_bits - 2 * g;
            if (g >= 1)
                twiddle_stages = lane_bits - 2 * g;
        }

        if (t->shifts[j] > 0) {
            rms += 0.75 * pow(2.0, shift_stages / 2.0 - after);
            largest += 0.75 * pow(2.0, shift_stages - after);
        }
        if (twiddle_stages >= 0) {
            rms += 0.75 * pow(2.0, twiddle_stages / 2.0 - after);
            largest += 0.75 * pow(2.0, twiddle_stages - after) +
                       pow(2.0, twiddle_stages - after + 1);
        }
    }
    rms += pow(2.0, -14.0) * pairs * sigma;
    *bound_rms = rms;
    *bound_max = largest;
}

/* ==========================================================================
 * Records
 * ========================================================================== */

static unsigned *record_new(int kind, int band, int status)
{
    unsigned *words;

    if (acq.record_count >= RECORDS_MAX) {
        error("%d records queued and not taken", acq.record_count);
        acq.record_head = (acq.record_head + 1) % RECORDS_MAX;
        acq.record_count--;
    }
    words = acq.records[(acq.record_head + acq.record_count) % RECORDS_MAX];
    acq.record_count++;
    memset(words, 0, KGA_RECORD_WORDS * sizeof(unsigned));
    set_field(words, 0, 4, (uint64_t)kind);
    set_field(words, 4, 2, (uint64_t)band);
    set_field(words, 16, 8, (uint64_t)status);
    set_field(words, 24, 8, (uint64_t)acq.job_number);
    return words;
}

static void record_result(int kind, int status, int index, const bin_t *bin)
{
    unsigned *words = record_new(kind, 0, status);

    if (bin) {
        set_field(words, 32, 8, (uint64_t)index);
        set_field(words, 48, 16, (uint64_t)bin->phase);
        set_field(words, 64, 32, bin->peak);
        set_field(words, 96, 32, bin->second);
        set_field(words, 128, 32, bin->floor_value);
        set_field(words, 160, 8, (uint64_t)bin->exponent);
    }
    set_field(words, 168, 64, acq.first);
}

static void record_job(int status, unsigned samples)
{
    const int band = (acq.set.job == KGA_JOB_CAPTURE && acq.set.source < BANDS) ? acq.set.source
                                                                                : 0;
    unsigned *words = record_new(KGA_KIND_JOB, band, status);

    set_field(words, 32, 3, (uint64_t)acq.set.job);
    set_field(words, 64, 17, samples);
    set_field(words, 168, 64, acq.first);
}

int kgm_acq_record_pop(unsigned *words16)
{
    if (acq.record_count == 0)
        return 0;
    memcpy(words16, acq.records[acq.record_head], KGA_RECORD_WORDS * sizeof(unsigned));
    acq.record_head = (acq.record_head + 1) % RECORDS_MAX;
    acq.record_count--;
    return 1;
}

/* ==========================================================================
 * Settings check
 * ========================================================================== */

static int slot_exists(int slot, int log2)
{
    return (slot + 1) << log2 <= 2 * acq.points;
}

static int check_settings(void)
{
    const settings_t *set = &acq.set;
    const int points = 1 << set->log2;
    const int job = set->job;

    if (job > KGA_JOB_SNAPSHOT_IN)
        return KGA_STATUS_BAD_SETTING;
    if ((job == KGA_JOB_CAPTURE || job == KGA_JOB_SNAPSHOT_OUT || job == KGA_JOB_SNAPSHOT_IN) &&
        (set->length < 1 || set->length > (unsigned)acq.snapshot_size))
        return KGA_STATUS_BAD_SETTING;
    if (job == KGA_JOB_CAPTURE && set->decim != 0 &&
        (set->decim < DECIM_ONE || set->decim >= DECIM_LIMIT))
        return KGA_STATUS_BAD_SETTING;
    if (job == KGA_JOB_SEARCH || job == KGA_JOB_SPECTRUM) {
        if (set->log2 < LOG2_MIN || set->log2 > acq.log2_points)
            return KGA_STATUS_BAD_SETTING;
    }
    if (job == KGA_JOB_SEARCH) {
        if (set->blocks < 1 || set->blocks * points > acq.snapshot_size)
            return KGA_STATUS_BAD_SETTING;
        if (set->bins < 1)
            return KGA_STATUS_BAD_SETTING;
    }
    if (job == KGA_JOB_SEARCH || job == KGA_JOB_SPECTRUM) {
        if (!slot_exists(set->slot, set->log2))
            return KGA_STATUS_SLOT_REFUSED;
    }
    if (job == KGA_JOB_SEARCH) {
        if (!acq.slot_valid[set->slot] || acq.slot_size[set->slot] != points)
            return KGA_STATUS_SLOT_REFUSED;
    }
    if (job == KGA_JOB_SPECTRUM) {
        const uint64_t length = set->code[1] & 0x3FFFu;
        const uint64_t periods = (set->code[1] >> 16) & 0xFFu;
        const int modulation = (int)((set->code[0] >> 5) & 3u);

        if (length * periods > (uint64_t)points / 2 || modulation == 3)
            return KGA_STATUS_SLOT_REFUSED;
    }
    return KGA_STATUS_DONE;
}

/* ==========================================================================
 * Search
 * ========================================================================== */

static point_t frame_x[KGA_POINTS_MAX];
static point_t frame_f[KGA_POINTS_MAX];
static point_t frame_y[KGA_POINTS_MAX];
static uint32_t cells[KGA_POINTS_MAX];

static void doppler_block(int block, uint32_t word, int points)
{
    int n;

    for (n = 0; n < points; n++) {
        const uint8_t byte = acq.snapshot[block * points + n];
        const int s_i = sign4(byte);
        const int s_q = sign4(byte >> 4);
        const int k = (int)(((uint32_t)n * word) >> 26);
        const int c = acq.trig_cos[k];
        const int s = acq.trig_sin[k];

        frame_x[n].i = s_i * c + s_q * s;
        frame_x[n].q = s_q * c - s_i * s;
    }
}

/* Forward transform, product with the cached spectrum and inverse transform
 * of one block. Returns the exponent of the powers left in frame_y. */
static int search_frame(int block, uint32_t word, int train, int *flag)
{
    const settings_t *set = &acq.set;
    const int points = 1 << set->log2;
    const int base = set->slot * points;
    int exponent;
    int k;

    doppler_block(block, word, points);
    *flag = 0;
    exponent = transform_forward(&acq.forward, set->log2, train, 0, frame_x, frame_f, flag);
    for (k = 0; k < points; k++) {
        const int64_t x_i = frame_f[k].i;
        const int64_t x_q = frame_f[k].q;
        const int64_t c_i = acq.cache_i[base + k];
        const int64_t c_q = acq.cache_q[base + k];

        frame_f[k].i = (int32_t)shift_floor(x_i * c_i + x_q * c_q + 128, PRODUCT_SHIFT);
        frame_f[k].q = (int32_t)shift_floor(x_q * c_i - x_i * c_q + 128, PRODUCT_SHIFT);
    }
    exponent += acq.slot_exponent[set->slot] + PRODUCT_SHIFT;
    return transform_inverse(&acq.inverse, set->log2, train, exponent, frame_f, frame_y, flag);
}

static uint32_t shift_logical(uint32_t value, int bits)
{
    return bits >= 32 ? 0u : value >> bits;
}

static void bin_values(bin_t *bin, int points, int window)
{
    uint64_t total = 0;
    uint32_t peak = 0;
    uint32_t second = 0;
    int phase = 0;
    int c;

    for (c = 0; c < points; c++) {
        if (cells[c] > peak || c == 0) {
            peak = cells[c];
            phase = c;
        }
    }
    for (c = 0; c < points; c++) {
        const int ahead = (c - phase + points) % points;
        const int behind = (phase - c + points) % points;
        const int distance = ahead < behind ? ahead : behind;

        if (distance > window) {
            if (cells[c] > second)
                second = cells[c];
            total += cells[c];
        } else {
            total += cells[(c + points / 2) % points];
        }
    }
    total /= (uint64_t)points;
    bin->peak = peak;
    bin->second = second;
    bin->floor_value = total > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)total;
    bin->phase = phase;
}

/* 1 when a * 2^ea is above b * 2^eb */
static int above(uint32_t a, int ea, uint32_t b, int eb)
{
    int la;
    int lb;
    int low;

    if (a == 0)
        return 0;
    if (b == 0)
        return 1;
    la = bit_length(a) + ea;
    lb = bit_length(b) + eb;
    if (la != lb)
        return la > lb;
    low = ea < eb ? ea : eb;
    return ((uint64_t)a << (ea - low)) > ((uint64_t)b << (eb - low));
}

static void run_search(void)
{
    const settings_t *set = &acq.set;
    const int points = 1 << set->log2;
    int flag;
    int d;

    /* training frame, result discarded */
    (void)search_frame(0, set->doppler[0], 1, &flag);

    acq.any_saturated = 0;
    acq.best = 0;
    for (d = 0; d < set->bins; d++) {
        bin_t *bin = &acq.bin[d];
        int exponent = 0;
        int marked = 0;
        int block;

        for (block = 0; block < set->blocks; block++) {
            const int e_out = search_frame(block, set->doppler[d], 0, &flag);
            const int power_exponent = 2 * e_out;
            int c;

            marked |= flag;
            if (block == 0) {
                for (c = 0; c < points; c++)
                    cells[c] = (uint32_t)((int64_t)frame_y[c].i * frame_y[c].i +
                                          (int64_t)frame_y[c].q * frame_y[c].q);
                exponent = power_exponent;
                continue;
            }
            {
                const int common = exponent > power_exponent ? exponent : power_exponent;

                for (c = 0; c < points; c++) {
                    const uint32_t power = (uint32_t)((int64_t)frame_y[c].i * frame_y[c].i +
                                                      (int64_t)frame_y[c].q * frame_y[c].q);
                    const uint64_t sum = (uint64_t)shift_logical(cells[c], common - exponent) +
                                         shift_logical(power, common - power_exponent);

                    if (sum > 0xFFFFFFFFull) {
                        cells[c] = 0xFFFFFFFFu;
                        marked = 1;
                    } else {
                        cells[c] = (uint32_t)sum;
                    }
                }
                exponent = common;
            }
        }
        bin_values(bin, points, set->window);
        bin->exponent = exponent;
        bin->saturated = marked;
        acq.any_saturated |= marked;
        if (d > 0 && above(bin->peak, bin->exponent, acq.bin[acq.best].peak,
                           acq.bin[acq.best].exponent))
            acq.best = d;
    }
    acq.own_status = acq.any_saturated ? KGA_STATUS_SATURATED : KGA_STATUS_DONE;
}

void kgm_acq_bin_result(int bin, unsigned *peak, unsigned *second, unsigned *floor_value,
                        int *exponent, int *phase, int *saturated_out)
{
    if (bin < 0 || bin >= KGA_DOPPLER_LIST)
        return;
    *peak = acq.bin[bin].peak;
    *second = acq.bin[bin].second;
    *floor_value = acq.bin[bin].floor_value;
    *exponent = acq.bin[bin].exponent;
    *phase = acq.bin[bin].phase;
    *saturated_out = acq.bin[bin].saturated;
}

/* ==========================================================================
 * Spectrum build
 * ========================================================================== */

static unsigned parity(uint32_t x)
{
    x ^= x >> 16;
    x ^= x >> 8;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return x & 1u;
}

static uint8_t replica_chips[16384];

static void replica_code(int length)
{
    const uint32_t *code = acq.set.code;
    const int memory = (int)((code[0] >> 2) & 1u);
    uint32_t state[2] = {code[3] & 0x3FFFu, code[5] & 0x3FFFu};
    const uint32_t feedback[2] = {code[2] & 0x3FFFu, code[4] & 0x3FFFu};
    const uint32_t output[2] = {(code[2] >> 16) & 0x3FFFu, (code[4] >> 16) & 0x3FFFu};
    const uint32_t base = code[6] & 0x7FFFFu;
    int j;
    int r;

    for (j = 0; j < length; j++) {
        if (memory) {
            const uint32_t bit = (base + (uint32_t)j) % CODEMEM_BITS;
            const uint32_t *word = acq.codemem[bit >> 7];

            replica_chips[j] = (uint8_t)((word[(bit & 127) >> 5] >> (bit & 31)) & 1u);
        } else {
            replica_chips[j] = (uint8_t)(parity(state[0] & output[0]) ^
                                         parity(state[1] & output[1]));
            for (r = 0; r < 2; r++)
                state[r] = ((state[r] << 1) | parity(state[r] & feedback[r])) & 0x3FFFu;
        }
    }
}

static void replica(int log2, point_t *x)
{
    const uint32_t *code = acq.set.code;
    const int points = 1 << log2;
    const uint64_t length = code[1] & 0x3FFFu;
    const uint64_t periods = (code[1] >> 16) & 0xFFu;
    const int modulation = (int)((code[0] >> 5) & 3u);
    int n;

    /* A zero length or period count spans no chip, so the replica is zero. */
    if (length == 0 || periods == 0) {
        memset(x, 0, (size_t)points * sizeof(point_t));
        return;
    }
    replica_code((int)length);
    for (n = 0; n < points; n++) {
        const uint64_t position = (uint64_t)n * periods * length;
        const int chip = (int)((position >> log2) % length);
        const uint64_t fraction = (position & (uint64_t)(points - 1)) << (32 - log2);
        const int sc1 = fraction < (1ull << 31) ? 1 : -1;
        const int sc6 = ((12 * fraction) >> 32) & 1 ? -1 : 1;
        const int value = replica_chips[chip] ? -1 : 1;

        x[n].q = 0;
        if (modulation == 1)
            x[n].i = value * sc1;
        else if (modulation == 2)
            x[n].i = value * (3 * sc1 - sc6);
        else
            x[n].i = value;
        x[n].i *= 1 << REPLICA_SCALE_BITS;
    }
}

static void run_build(void)
{
    const settings_t *set = &acq.set;
    const int points = 1 << set->log2;
    const int base = set->slot * points;
    int flag = 0;
    int first_exponent;
    int second_exponent;
    int slot_exponent;
    int shift;
    int32_t largest = 0;
    int k;

    replica(set->log2, frame_x);
    first_exponent = transform_forward(&acq.forward, set->log2, 1, 0, frame_x, frame_f, &flag);
    for (k = 0; k < points; k++) {
        const int32_t i = frame_f[k].i < 0 ? -frame_f[k].i : frame_f[k].i;
        const int32_t q = frame_f[k].q < 0 ? -frame_f[k].q : frame_f[k].q;

        if (i > largest)
            largest = i;
        if (q > largest)
            largest = q;
    }

    /* The slot exponent drops the replica scale, and the store shift puts it back. */
    slot_exponent = first_exponent - REPLICA_SCALE_BITS +
                    (bit_length((uint64_t)largest) > CACHE_BITS
                         ? bit_length((uint64_t)largest) - CACHE_BITS
                         : 0);
    if (slot_exponent < 0)
        error("spectrum build slot exponent %d is negative", slot_exponent);

    second_exponent = transform_forward(&acq.forward, set->log2, 0, 0, frame_x, frame_f, &flag);
    shift = slot_exponent + REPLICA_SCALE_BITS - second_exponent;
    for (k = 0; k < points; k++) {
        int64_t v[2] = {frame_f[k].i, frame_f[k].q};
        int c;

        for (c = 0; c < 2; c++) {
            if (shift > 0)
                v[c] = shift_floor(v[c] + ((int64_t)1 << (shift - 1)), shift);
            else
                v[c] = v[c] * ((int64_t)1 << -shift);
            if (v[c] > CACHE_LIMIT)
                v[c] = CACHE_LIMIT;
            if (v[c] < -CACHE_LIMIT)
                v[c] = -CACHE_LIMIT;
        }
        acq.cache_i[base + k] = (int8_t)v[0];
        acq.cache_q[base + k] = (int8_t)v[1];
    }
    acq.slot_valid[set->slot] = 1;
    acq.slot_size[set->slot] = points;
    acq.slot_exponent[set->slot] = slot_exponent;
    acq.own_status = flag ? KGA_STATUS_SATURATED : KGA_STATUS_DONE;
}

/* A build clears, at its start, every slot whose points overlap its own. */
static void clear_overlapping(int slot, int points)
{
    const int low = slot * points;
    const int high = low + points;
    int s;

    for (s = 0; s < KGA_SLOTS; s++) {
        if (acq.slot_valid[s]) {
            const int other_low = s * acq.slot_size[s];
            const int other_high = other_low + acq.slot_size[s];

            if (other_low < high && low < other_high)
                acq.slot_valid[s] = 0;
        }
    }
}

/* ==========================================================================
 * Jobs
 * ========================================================================== */

static void start_job(void)
{
    settings_t *set = &acq.set;

    set->job = (int)((acq.ctrl >> 4) & 7u);
    set->bin_records = (int)((acq.ctrl >> 2) & 1u);
    set->source = (int)((acq.ctrl >> 8) & 3u);
    set->raw_l5 = (int)((acq.ctrl >> 10) & 1u);
    set->log2 = (int)(acq.size & 0xFu);
    set->blocks = (int)((acq.size >> 8) & 0xFu);
    set->bins = (int)((acq.size >> 16) & 0x3Fu);
    set->mixer = acq.mixer;
    set->decim = acq.decim;
    set->length = acq.length;
    set->slot = (int)acq.cache;
    set->window = (int)acq.window;
    set->address = ((uint64_t)acq.addr_hi << 32) | acq.addr_lo;
    memcpy(set->code, acq.code, sizeof(set->code));
    memcpy(set->doppler, acq.doppler, sizeof(set->doppler));

    acq.busy = 1;
    acq.job_number = (acq.job_number + 1) & 0xFF;
    acq.bins_done = 0;
    acq.load_beats = 0;
    acq.own_status = check_settings();
    acq.checked = acq.own_status == KGA_STATUS_DONE;
    if (!acq.checked)
        return;

    switch (set->job) {
    case KGA_JOB_SEARCH:
        run_search();
        break;
    case KGA_JOB_SPECTRUM:
        clear_overlapping(set->slot, 1 << set->log2);
        run_build();
        break;
    default:
        break;
    }
}

/* Snapshot samples of a ring capture complete before input 1024 * block */
unsigned kgm_acq_overrun_count(unsigned block)
{
    const uint64_t inputs = (uint64_t)block * BLOCK_SAMPLES;
    uint64_t complete;

    if (acq.set.decim == 0)
        complete = inputs;
    else
        complete = (inputs * DECIM_ONE) / acq.set.decim;
    return complete < acq.set.length ? (unsigned)complete : acq.set.length;
}

/* Stores the first `count` snapshot samples of a capture from `first_input`
 * on and zeroes the rest of the last word. Returns 0 when an input is not
 * in the history. */
static int capture(uint64_t first_input, unsigned count)
{
    const settings_t *set = &acq.set;
    const int raw = set->source == 3;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    int shift = 0;
    uint64_t m = 0;
    unsigned stored = 0;
    unsigned j;

    if (set->decim != 0)
        shift = 7 + (bit_length(set->decim) - 1 - 16) / 2 + raw;

    while (stored < count) {
        int x_i;
        int x_q;
        uint8_t direct;

        if (!capture_input(first_input, m, &x_i, &x_q, &direct)) {
            error("capture input %llu (from %llu) is not in the sample history",
                  (unsigned long long)(first_input + m), (unsigned long long)first_input);
            return 0;
        }
        if (set->decim == 0) {
            acq.snapshot[stored++] = direct;
        } else {
            const uint32_t phase = (uint32_t)(m * set->mixer);
            const int k = (int)(phase >> 26);
            const int c = acq.trig_cos[k];
            const int s = acq.trig_sin[k];
            const uint64_t output = (m * DECIM_ONE) / set->decim;
            const uint64_t next = ((m + 1) * DECIM_ONE) / set->decim;

            sum_i += x_i * c + x_q * s;
            sum_q += x_q * c - x_i * s;
            if (output != stored) {
                error("decimator output %llu where %u was due", (unsigned long long)output, stored);
                return 0;
            }
            if (next != output) {
                int64_t y[2] = {sum_i, sum_q};
                int comp;

                for (comp = 0; comp < 2; comp++) {
                    y[comp] = shift_floor(y[comp] + ((int64_t)1 << (shift - 1)), shift);
                    if (y[comp] > LEVEL_IN_MAX)
                        y[comp] = LEVEL_IN_MAX;
                    if (y[comp] < -LEVEL_IN_MAX)
                        y[comp] = -LEVEL_IN_MAX;
                }
                acq.snapshot[stored++] = (uint8_t)(((y[1] & 15) << 4) | (y[0] & 15));
                sum_i = 0;
                sum_q = 0;
            }
        }
        m++;
    }
    for (j = count; j % 8 != 0 && j < (unsigned)acq.snapshot_size; j++)
        acq.snapshot[j] = 0;
    return 1;
}

static int finish_capture(int status, uint64_t first, unsigned count)
{
    const settings_t *set = &acq.set;
    const int ring = set->source < BANDS;
    const uint64_t block_counts = ring ? (uint64_t)BLOCK_SAMPLES * band_decimation[set->source]
                                       : 1;
    uint64_t first_input = first;
    int ok = 1;

    if (ring) {
        if (first % block_counts != 0) {
            error("ring capture first count %llu is not the start of a block",
                  (unsigned long long)first);
            ok = 0;
        }
        first_input = first / (uint64_t)band_decimation[set->source];
    }

    switch (status) {
    case KGA_STATUS_DONE:
        if (count != set->length) {
            error("capture done with %u samples of %u", count, set->length);
            ok = 0;
        }
        break;
    case KGA_STATUS_OVERRUN: {
        unsigned block;
        int found = 0;

        if (!ring) {
            error("raw capture ended with OVERRUN");
            ok = 0;
            break;
        }
        for (block = 0; kgm_acq_overrun_count(block) < set->length; block++) {
            if (kgm_acq_overrun_count(block) == count)
                found = 1;
        }
        if (!found) {
            error("OVERRUN capture stored %u samples, which ends no block of %u", count,
                  set->length);
            ok = 0;
        }
        break;
    }
    case KGA_STATUS_ABORTED:
    case KGA_STATUS_TIMEBASE:
        if (count > set->length) {
            error("cut capture stored %u samples of %u", count, set->length);
            ok = 0;
        }
        break;
    default:
        error("capture ended with status %d", status);
        ok = 0;
        break;
    }
    if (!ok)
        return -1;

    if (count > 0 || status == KGA_STATUS_DONE) {
        if (!capture(first_input, count))
            return -1;
        acq.first = first;
    } else {
        /* A cut capture that stored nothing may or may not have taken an
         * input sample, so its first count is taken as the record has it. */
        acq.first = first;
    }
    record_job(status, count);
    return 0;
}

static int finish_search(int status, unsigned count)
{
    const settings_t *set = &acq.set;
    const unsigned written = set->bin_records ? (unsigned)set->bins : 0;
    int d;

    if (status == acq.own_status) {
        for (d = 0; d < (int)written; d++)
            record_result(KGA_KIND_BIN, acq.bin[d].saturated ? KGA_STATUS_SATURATED
                                                              : KGA_STATUS_DONE,
                          d, &acq.bin[d]);
        record_result(KGA_KIND_SUMMARY, status, acq.best, &acq.bin[acq.best]);
        return 0;
    }
    if ((status != KGA_STATUS_ABORTED && status != KGA_STATUS_TIMEBASE) || count > written) {
        error("search ended with status %d after %u bin records, the model with %d", status,
              count, acq.own_status);
        return -1;
    }
    for (d = 0; d < (int)count; d++)
        record_result(KGA_KIND_BIN, acq.bin[d].saturated ? KGA_STATUS_SATURATED : KGA_STATUS_DONE,
                      d, &acq.bin[d]);
    record_result(KGA_KIND_SUMMARY, status, 0, NULL);
    return 0;
}

static int finish_build(int status)
{
    if (status != acq.own_status && status != KGA_STATUS_ABORTED &&
        status != KGA_STATUS_TIMEBASE) {
        error("spectrum build ended with status %d, the model with %d", status,
              acq.own_status);
        return -1;
    }
    if (status != acq.own_status)
        acq.slot_valid[acq.set.slot] = 0;
    record_job(status, 0);
    return 0;
}

static int finish_snapshot_out(int status, unsigned count)
{
    const unsigned length = acq.set.length;

    if (status == KGA_STATUS_DONE && count == length) {
        record_job(status, count);
        return 0;
    }
    if ((status != KGA_STATUS_ABORTED && status != KGA_STATUS_TIMEBASE) || count > length ||
        (count % SNAPSHOT_RECORD != 0 && count != length)) {
        error("snapshot to memory sent %u samples of %u with status %d", count, length, status);
        return -1;
    }
    record_job(status, count);
    return 0;
}

static int finish_snapshot_in(int status, unsigned count)
{
    const unsigned beats = (acq.set.length + BEAT_SAMPLES - 1) / BEAT_SAMPLES;

    acq.first = 0;
    if ((status == KGA_STATUS_DONE && count != BEAT_SAMPLES * beats) ||
        (status != KGA_STATUS_DONE && status != KGA_STATUS_ABORTED &&
         status != KGA_STATUS_TIMEBASE && status != KGA_STATUS_LOAD_ERROR) ||
        count % BEAT_SAMPLES != 0 || count > BEAT_SAMPLES * beats) {
        error("snapshot load of %u beats ended with status %d and %u samples", beats, status,
              count);
        return -1;
    }
    record_job(status, count);
    return 0;
}

int kgm_acq_finish(int status, unsigned long long first, unsigned count)
{
    int result;

    if (!acq.busy) {
        error("a job finished with status %d while the model had none running", status);
        return -1;
    }
    acq.busy = 0;

    /* A job refused by the settings check writes its final record alone. */
    if (!acq.checked) {
        if (acq.set.job == KGA_JOB_SEARCH)
            record_result(KGA_KIND_SUMMARY, acq.own_status, 0, NULL);
        else
            record_job(acq.own_status, 0);
        if (status != acq.own_status || count != 0) {
            error("job %d refused with status %d ended with status %d and count %u",
                  acq.set.job, acq.own_status, status, count);
            return -1;
        }
        return 0;
    }

    switch (acq.set.job) {
    case KGA_JOB_CAPTURE:
        result = finish_capture(status, first, count);
        break;
    case KGA_JOB_SEARCH:
        result = finish_search(status, count);
        break;
    case KGA_JOB_SPECTRUM:
        result = finish_build(status);
        break;
    case KGA_JOB_SNAPSHOT_OUT:
        result = finish_snapshot_out(status, count);
        break;
    default:
        result = finish_snapshot_in(status, count);
        break;
    }
    if (result == 0)
        acq.own_status = status;
    return result;
}

/* ==========================================================================
 * Loads
 * ========================================================================== */

static void store_beat(int beat, unsigned w0, unsigned w1, unsigned w2, unsigned w3)
{
    const unsigned words[4] = {w0, w1, w2, w3};
    int p;

    for (p = 0; p < BEAT_SAMPLES; p++) {
        const int index = BEAT_SAMPLES * beat + p;

        if (index < acq.snapshot_size)
            acq.snapshot[index] = (uint8_t)(words[p >> 2] >> (8 * (p & 3)));
    }
}

void kgm_acq_load_beat(int beat, unsigned w0, unsigned w1, unsigned w2, unsigned w3)
{
    if (beat < 0) {
        error("snapshot load beat %d", beat);
        return;
    }
    store_beat(beat, w0, w1, w2, w3);
}

void kgm_acq_snapshot_beat(int beat, unsigned w0, unsigned w1, unsigned w2, unsigned w3)
{
    if (beat < 0)
        return;
    store_beat(beat, w0, w1, w2, w3);
}

/* ==========================================================================
 * Queries
 * ========================================================================== */

int kgm_acq_busy(void)
{
    return acq.busy;
}

int kgm_acq_job(void)
{
    return acq.set.job;
}

int kgm_acq_status(void)
{
    return acq.own_status;
}

int kgm_acq_job_number(void)
{
    return acq.job_number;
}

int kgm_acq_snapshot(int index)
{
    tables();
    if (index < 0 || index >= acq.snapshot_size)
        return 0;
    return acq.snapshot[index];
}

unsigned long long kgm_acq_first(void)
{
    return acq.first;
}

int kgm_acq_slot(int slot, int *size, int *exponent)
{
    if (slot < 0 || slot >= KGA_SLOTS)
        return 0;
    *size = acq.slot_size[slot];
    *exponent = acq.slot_exponent[slot];
    return acq.slot_valid[slot];
}

int kgm_acq_errors(void)
{
    return acq.errors;
}
