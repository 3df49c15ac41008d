/* ============================================================================
 * notch_ref.c : mitigation chain with notches, stimulus and measurements
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#define BANDS          3
#define NOTCHES        2
#define JAMMERS        2
#define WINDOW_LOG2    10
#define WINDOW_SIZE    (1 << WINDOW_LOG2)
#define TABLE_SIZE     1024
#define TABLE_SCALE    2047
#define PHASE_MASK     0xFFFFFFu
#define FREQUENCY_ROOM 24
#define START_0        0x400000
#define START_1        0xC00000
#define FIFO_SIZE      64
#define PI             3.14159265358979323846

/* ==========================================================================
 * Arithmetic helpers
 * ========================================================================== */

static int64_t floor_shift(int64_t value, int shift)
{
    return value >= 0 ? value >> shift : -((-value + ((int64_t)1 << shift) - 1) >> shift);
}

static int64_t clamp(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : value > high ? high : value;
}

static int sign_of(int64_t value)
{
    return (value > 0) - (value < 0);
}

static int table_cos[TABLE_SIZE];
static int table_sin[TABLE_SIZE];
static int table_ready;

static void build_table(void)
{
    int p;

    if (table_ready)
        return;
    for (p = 0; p < TABLE_SIZE; p++) {
        table_cos[p] = (int)lround(TABLE_SCALE * cos(2.0 * PI * p / TABLE_SIZE));
        table_sin[p] = (int)lround(TABLE_SCALE * sin(2.0 * PI * p / TABLE_SIZE));
    }
    table_ready = 1;
}

/* ==========================================================================
 * Chain state
 * ========================================================================== */

typedef struct {
    int blank_enable;
    int blank_threshold;
    int blank_hold;
    int notch_enable;
    int shift;
    int scale;
} settings_t;

typedef struct {
    int64_t  amplitude_i;
    int64_t  amplitude_q;
    uint32_t phase;
    uint32_t frequency;
} notch_t;

typedef struct {
    double amplitude;
    double frequency;
    double sweep;
    double phase;
} jammer_t;

typedef struct {
    double phase[JAMMERS];
    double frequency[JAMMERS];
} record_t;

typedef struct {
    settings_t pending;
    settings_t active;
    notch_t    notch[NOTCHES];
    int        hold;
    int        window_frequency[NOTCHES];
    double     window_jammer[JAMMERS];

    /* Stimulus */
    jammer_t jammer[JAMMERS];
    double   noise;
    long     generated;

    /* Measurement */
    record_t fifo[FIFO_SIZE];
    int      fifo_head;
    int      fifo_count;
    long     pushed;
    long     unlocked[JAMMERS];
    int      bound;
    double   output_sum_i[JAMMERS];
    double   output_sum_q[JAMMERS];
    long     output_count;
    double   model_sum_i[JAMMERS];
    double   model_sum_q[JAMMERS];
    long     model_count;
    int      measuring;
} band_t;

static band_t   bands[BANDS];
static uint64_t random_state = 1;
static int      errors;

static int band_ok(int band)
{
    if (band < 0 || band >= BANDS) {
        errors++;
        fprintf(stderr, "notch_ref: bad band %d\n", band);
        return 0;
    }
    return 1;
}

static void notch_start(notch_t *notch, int which)
{
    notch->amplitude_i = 0;
    notch->amplitude_q = 0;
    notch->phase = 0;
    notch->frequency = which == 0 ? START_0 : START_1;
}

/* ==========================================================================
 * Settings and restart
 * ========================================================================== */

void nref_config(int band, int blank_enable, int blank_threshold, int blank_hold,
                 int notch_enable, int shift, int scale)
{
    settings_t *pending;

    if (!band_ok(band))
        return;
    pending = &bands[band].pending;
    pending->blank_enable = blank_enable != 0;
    pending->blank_threshold = blank_threshold;
    pending->blank_hold = blank_hold;
    pending->notch_enable = notch_enable & 3;
    pending->shift = shift & 15;
    pending->scale = scale & 4095;
}

static void take_settings(band_t *state, int restart)
{
    int j;

    state->active = state->pending;
    for (j = 0; j < NOTCHES; j++)
        if (restart || !(state->active.notch_enable >> j & 1))
            notch_start(&state->notch[j], j);
}

void nref_restart(void)
{
    int b;

    build_table();
    for (b = 0; b < BANDS; b++) {
        band_t *state = &bands[b];

        take_settings(state, 1);
        state->hold = 0;
        state->fifo_count = 0;
        state->pushed = 0;
        state->unlocked[0] = -1;
        state->unlocked[1] = -1;
    }
}

/* ==========================================================================
 * One sample through the chain
 * ========================================================================== */

static int distance_lsb(uint32_t frequency, double jammer)
{
    double notch = (double)((int32_t)(frequency << 8) >> 8) / (1 << FREQUENCY_ROOM);
    double distance = fabs(notch - jammer);

    distance -= floor(distance);
    if (distance > 0.5)
        distance = 1.0 - distance;
    return (int)ceil(distance * 65536.0);
}

int nref_push(int band, short in_i, short in_q, signed char *out_i4, signed char *out_q4,
              signed char *out_blanked, long long index)
{
    band_t *state;
    const settings_t *set;
    int magnitude_i, magnitude_q, estimate, exceeds, blank;
    int64_t tone_i[NOTCHES], tone_q[NOTCHES];
    int trig_c[NOTCHES], trig_s[NOTCHES];
    int64_t y_i, y_q;
    int j;

    if (!band_ok(band))
        return 0;
    state = &bands[band];
    set = &state->active;

    /* Blanker */
    magnitude_i = in_i < 0 ? -in_i : in_i;
    magnitude_q = in_q < 0 ? -in_q : in_q;
    estimate = (magnitude_i > magnitude_q ? magnitude_i : magnitude_q)
             + ((magnitude_i < magnitude_q ? magnitude_i : magnitude_q) >> 1);
    exceeds = estimate > set->blank_threshold;
    blank = 0;
    if (set->blank_enable) {
        blank = exceeds || state->hold > 0;
        if (exceeds)
            state->hold = set->blank_hold;
        else if (state->hold > 0)
            state->hold--;
    } else {
        state->hold = 0;
    }

    /* Notch steps 1 to 4 */
    for (j = 0; j < NOTCHES; j++) {
        notch_t *notch = &state->notch[j];
        int p = (int)(notch->phase >> 14);
        int64_t b_i = floor_shift(notch->amplitude_i, 8);
        int64_t b_q = floor_shift(notch->amplitude_q, 8);

        trig_c[j] = table_cos[p];
        trig_s[j] = table_sin[p];
        tone_i[j] = floor_shift(b_i * trig_c[j] - b_q * trig_s[j] + (1 << 14), 15);
        tone_q[j] = floor_shift(b_i * trig_s[j] + b_q * trig_c[j] + (1 << 14), 15);
    }
    if (blank) {
        y_i = 0;
        y_q = 0;
    } else {
        y_i = clamp(in_i - tone_i[0] - tone_i[1], -8192, 8191);
        y_q = clamp(in_q - tone_q[0] - tone_q[1], -8192, 8191);
    }

    /* Notch steps 5 and 6 */
    for (j = 0; j < NOTCHES; j++) {
        notch_t *notch = &state->notch[j];

        if (!(set->notch_enable >> j & 1))
            continue;
        notch->phase = (notch->phase + notch->frequency) & PHASE_MASK;
        if (!blank) {
            const int64_t e_i = y_i * trig_c[j] + y_q * trig_s[j];
            const int64_t e_q = y_q * trig_c[j] - y_i * trig_s[j];
            const int64_t d = y_i * tone_q[j] - y_q * tone_i[j];
            const int64_t limit = (int64_t)1 << 26;

            notch->amplitude_i = clamp(notch->amplitude_i + floor_shift(e_i + 4, 3), -limit, limit - 1);
            notch->amplitude_q = clamp(notch->amplitude_q + floor_shift(e_q + 4, 3), -limit, limit - 1);
            notch->frequency = (uint32_t)((int64_t)notch->frequency - sign_of(d) * ((int64_t)1 << set->shift)) & PHASE_MASK;
        }
    }

    /* Requantizer, fixed scale */
    *out_i4 = (signed char)clamp(floor_shift(y_i * set->scale + 4096, 13), -7, 7);
    *out_q4 = (signed char)clamp(floor_shift(y_q * set->scale + 4096, 13), -7, 7);
    *out_blanked = (signed char)blank;

    /* Lock bookkeeping against the stimulus of this sample */
    if (state->fifo_count > 0) {
        const record_t *record = &state->fifo[(state->fifo_head + state->fifo_count - 1) % FIFO_SIZE];
        int k;

        for (k = 0; k < JAMMERS; k++) {
            int locked = 0;

            if (state->jammer[k].amplitude == 0.0)
                continue;
            for (j = 0; j < NOTCHES; j++)
                if ((set->notch_enable >> j & 1)
                    && distance_lsb(state->notch[j].frequency, record->frequency[k]) <= state->bound)
                    locked = 1;
            if (!locked)
                state->unlocked[k] = state->pushed;
            if (state->measuring) {
                state->model_sum_i[k] += y_i * cos(2 * PI * record->phase[k]) + y_q * sin(2 * PI * record->phase[k]);
                state->model_sum_q[k] += y_q * cos(2 * PI * record->phase[k]) - y_i * sin(2 * PI * record->phase[k]);
            }
            state->window_jammer[k] = record->frequency[k];
        }
        if (state->measuring)
            state->model_count++;
    }
    state->pushed++;

    /* Window end: latch, then the settings of the next window */
    if ((index & (WINDOW_SIZE - 1)) != WINDOW_SIZE - 1)
        return 0;
    for (j = 0; j < NOTCHES; j++)
        state->window_frequency[j] = (set->notch_enable >> j & 1)
            ? (int)(state->notch[j].frequency >> 8) : 0;
    take_settings(state, 0);
    return 1;
}

void nref_window(int band, int *frequency0, int *frequency1)
{
    if (!band_ok(band))
        return;
    *frequency0 = bands[band].window_frequency[0];
    *frequency1 = bands[band].window_frequency[1];
}

/* Jammer frequency at the window's last sample, in units of 2^-16 cycle */
double nref_window_jammer(int band, int jammer)
{
    if (!band_ok(band) || jammer < 0 || jammer >= JAMMERS)
        return 0.0;
    return bands[band].window_jammer[jammer] * 65536.0;
}

/* ==========================================================================
 * Stimulus
 * ========================================================================== */

static double uniform(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return ((random_state >> 11) + 0.5) / 9007199254740992.0;
}

static double gaussian(void)
{
    return sqrt(-2.0 * log(uniform())) * cos(2.0 * PI * uniform());
}

void nref_seed(int seed)
{
    random_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(unsigned)seed;
    if (random_state == 0)
        random_state = 1;
    memset(bands, 0, sizeof bands);
    errors = 0;
}

void nref_jammer(int band, int jammer, double amplitude, double frequency, double sweep)
{
    if (!band_ok(band) || jammer < 0 || jammer >= JAMMERS)
        return;
    bands[band].jammer[jammer].amplitude = amplitude;
    bands[band].jammer[jammer].frequency = frequency;
    bands[band].jammer[jammer].sweep = sweep;
    bands[band].jammer[jammer].phase = uniform();
}

void nref_noise(int band, double sigma)
{
    if (band_ok(band))
        bands[band].noise = sigma;
}

/* Next stimulus sample; pulse > 0 adds a pulse of that magnitude */
void nref_next(int band, int pulse, short *out_i, short *out_q)
{
    band_t *state;
    record_t record;
    double value_i, value_q;
    int k;

    if (!band_ok(band))
        return;
    state = &bands[band];
    value_i = state->noise * gaussian();
    value_q = state->noise * gaussian();
    for (k = 0; k < JAMMERS; k++) {
        jammer_t *jammer = &state->jammer[k];

        record.phase[k] = jammer->phase;
        record.frequency[k] = jammer->frequency;
        value_i += jammer->amplitude * cos(2.0 * PI * jammer->phase);
        value_q += jammer->amplitude * sin(2.0 * PI * jammer->phase);
        jammer->phase += jammer->frequency;
        jammer->phase -= floor(jammer->phase);
        jammer->frequency += jammer->sweep;
        jammer->frequency -= floor(jammer->frequency + 0.5);
    }
    if (pulse > 0) {
        value_i += pulse;
        value_q -= pulse;
    }
    *out_i = (short)clamp(llround(value_i), -8192, 8191);
    *out_q = (short)clamp(llround(value_q), -8192, 8191);
    if (state->fifo_count == FIFO_SIZE) {
        errors++;
        fprintf(stderr, "notch_ref: band %d stimulus queue overflow\n", band);
        return;
    }
    state->fifo[(state->fifo_head + state->fifo_count) % FIFO_SIZE] = record;
    state->fifo_count++;
    state->generated++;
}

/* ==========================================================================
 * Measurements
 * ========================================================================== */

void nref_bound(int band, int bound)
{
    if (band_ok(band))
        bands[band].bound = bound;
}

void nref_measure_start(int band)
{
    band_t *state;

    if (!band_ok(band))
        return;
    state = &bands[band];
    memset(state->output_sum_i, 0, sizeof state->output_sum_i);
    memset(state->output_sum_q, 0, sizeof state->output_sum_q);
    memset(state->model_sum_i, 0, sizeof state->model_sum_i);
    memset(state->model_sum_q, 0, sizeof state->model_sum_q);
    state->output_count = 0;
    state->model_count = 0;
    state->measuring = 1;
}

/* A design output sample, in order; it retires the oldest stimulus record */
void nref_output(int band, int i4, int q4)
{
    band_t *state;
    const record_t *record;
    int k;

    if (!band_ok(band))
        return;
    state = &bands[band];
    if (state->fifo_count == 0) {
        errors++;
        fprintf(stderr, "notch_ref: band %d output without a stimulus record\n", band);
        return;
    }
    record = &state->fifo[state->fifo_head];
    state->fifo_head = (state->fifo_head + 1) % FIFO_SIZE;
    state->fifo_count--;
    if (!state->measuring)
        return;
    for (k = 0; k < JAMMERS; k++) {
        state->output_sum_i[k] += i4 * cos(2 * PI * record->phase[k]) + q4 * sin(2 * PI * record->phase[k]);
        state->output_sum_q[k] += q4 * cos(2 * PI * record->phase[k]) - i4 * sin(2 * PI * record->phase[k]);
    }
    state->output_count++;
}

/* Depth in dB from the 4-bit outputs, scaled back by 8192 / scale */
double nref_output_depth(int band, int jammer)
{
    band_t *state;
    double mean;

    if (!band_ok(band) || jammer < 0 || jammer >= JAMMERS)
        return 0.0;
    state = &bands[band];
    if (state->output_count == 0 || state->active.scale == 0)
        return 0.0;
    mean = hypot(state->output_sum_i[jammer], state->output_sum_q[jammer]) / state->output_count
         * 8192.0 / state->active.scale;
    return 20.0 * log10(state->jammer[jammer].amplitude / (mean > 1e-9 ? mean : 1e-9));
}

/* Depth in dB from the 14-bit notch output of this reference */
double nref_model_depth(int band, int jammer)
{
    band_t *state;
    double mean;

    if (!band_ok(band) || jammer < 0 || jammer >= JAMMERS)
        return 0.0;
    state = &bands[band];
    if (state->model_count == 0)
        return 0.0;
    mean = hypot(state->model_sum_i[jammer], state->model_sum_q[jammer]) / state->model_count;
    return 20.0 * log10(state->jammer[jammer].amplitude / (mean > 1e-9 ? mean : 1e-9));
}

/* Sample count since the restart from which the jammer stayed locked */
long long nref_lock(int band, int jammer)
{
    if (!band_ok(band) || jammer < 0 || jammer >= JAMMERS)
        return -1;
    return bands[band].unlocked[jammer] + 1;
}

/* Frequency of a notch in units of 2^-24 cycle, for reports */
int nref_frequency(int band, int notch)
{
    if (!band_ok(band) || notch < 0 || notch >= NOTCHES)
        return 0;
    return (int)bands[band].notch[notch].frequency;
}

int nref_errors(void)
{
    return errors;
}
