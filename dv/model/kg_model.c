/* ==========================================================================
 * kg_model.c : sample path reference model
 * ========================================================================== */

#include "kg_model.h"
#include "kg_notch_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

/* ==========================================================================
 * Constants and helpers
 * ========================================================================== */

#define HB_TAPS       11
#define HB_SHIFT      9
#define HB_ROUND      256
#define HB_STAGES_MAX 3
#define DFE_MAX       8191
#define DFE_MIN       (-8192)

#define TRIG_STEPS 64
#define TRIG_AMPL  127.0

#define WINDOW_LOG2 10
#define WINDOW_SIZE (1 << WINDOW_LOG2)
#define REQ_SHIFT   13
#define REQ_ROUND   4096
#define REQ_MAX     7
#define REQ_BIG     5
#define SCALE_MAX   4095

#define HIST_BINS     16
#define HIST_LOG2_MIN 10
#define HIST_LOG2_MAX 24
#define GAIN_RESET    128
#define GAIN_MAX      255

static const int64_t half_band[HB_TAPS] = {3, 0, -25, 0, 150, 256,
                                           150, 0, -25, 0, 3};

/* Floor shift, independent of how the compiler shifts negative values */
static int64_t shift_floor(int64_t value, int bits)
{
    if (value >= 0)
        return value >> bits;
    return -((-value - 1) >> bits) - 1;
}

static int64_t clamp64(int64_t value, int64_t low, int64_t high)
{
    if (value < low)
        return low;
    if (value > high)
        return high;
    return value;
}

static int band_ok(int band)
{
    if (band >= 0 && band < KGM_BANDS)
        return 1;
    fprintf(stderr, "kg_model: band %d out of range\n", band);
    return 0;
}

/* ==========================================================================
 * Front end
 * ========================================================================== */

typedef struct {
    int32_t i[HB_TAPS];
    int32_t q[HB_TAPS];
} hb_line_t;

typedef struct {
    uint32_t           nco;
    int                stages;
    int                complex_input;
    hb_line_t          line[HB_STAGES_MAX];
    unsigned long long index;
    short              out_i;
    short              out_q;
} fe_band_t;

static struct {
    int                ready;
    int                trig_cos[TRIG_STEPS];
    int                trig_sin[TRIG_STEPS];
    unsigned long long c0;
    unsigned long long next;
    int                started;
    int                errors;
    fe_band_t          band[KGM_BANDS];
} fe;

static void fe_tables(void)
{
    const double pi = 3.14159265358979323846;
    int k;

    if (fe.ready)
        return;
    for (k = 0; k < TRIG_STEPS; k++) {
        fe.trig_cos[k] = (int)lround(TRIG_AMPL * cos(2.0 * pi * k / TRIG_STEPS));
        fe.trig_sin[k] = (int)lround(TRIG_AMPL * sin(2.0 * pi * k / TRIG_STEPS));
    }
    fe.ready = 1;
}

void kgm_fe_restart(unsigned long long c0, unsigned nco_l1, unsigned nco_g1,
                    unsigned nco_l5)
{
    static const int stages[KGM_BANDS] = {2, 3, 1};
    const unsigned nco[KGM_BANDS] = {nco_l1, nco_g1, nco_l5};
    int b;

    fe_tables();
    fe.c0 = c0;
    fe.next = c0;
    fe.started = 0;
    fe.errors = 0;
    for (b = 0; b < KGM_BANDS; b++) {
        memset(&fe.band[b], 0, sizeof(fe.band[b]));
        fe.band[b].nco = nco[b];
        fe.band[b].stages = stages[b];
        fe.band[b].complex_input = (b != KGM_BAND_L5);
    }
}

/* Pushes one input into a stage and returns 1 with an output when the
 * count is a multiple of 2^stage. */
static int hb_stage(hb_line_t *line, int stage, unsigned long long count,
                    int32_t in_i, int32_t in_q, int32_t *out_i,
                    int32_t *out_q)
{
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    int k;

    memmove(&line->i[1], &line->i[0], (HB_TAPS - 1) * sizeof(int32_t));
    memmove(&line->q[1], &line->q[0], (HB_TAPS - 1) * sizeof(int32_t));
    line->i[0] = in_i;
    line->q[0] = in_q;

    if (count & ((1ULL << stage) - 1))
        return 0;

    for (k = 0; k < HB_TAPS; k++) {
        acc_i += half_band[k] * line->i[k];
        acc_q += half_band[k] * line->q[k];
    }
    *out_i = (int32_t)clamp64(shift_floor(acc_i + HB_ROUND, HB_SHIFT), DFE_MIN, DFE_MAX);
    *out_q = (int32_t)clamp64(shift_floor(acc_q + HB_ROUND, HB_SHIFT), DFE_MIN, DFE_MAX);
    return 1;
}

int kgm_fe_push(unsigned long long count, unsigned char code_i,
                unsigned char code_q, unsigned char code_l5)
{
    const int32_t level_i = 2 * (code_i & 15) - 15;
    const int32_t level_q = 2 * (code_q & 15) - 15;
    const int32_t level_l5 = 2 * (code_l5 & 15) - 15;
    int mask = 0;
    int b;

    fe_tables();
    if (count < fe.c0)
        return 0;
    if (fe.started && count != fe.next) {
        fe.errors++;
        fprintf(stderr, "kg_model: front end got count %llu, expected %llu\n",
                count, fe.next);
    }
    fe.started = 1;
    fe.next = count + 1;

    for (b = 0; b < KGM_BANDS; b++) {
        fe_band_t *band = &fe.band[b];
        const uint32_t phase = (uint32_t)((count - fe.c0) * (unsigned long long)band->nco);
        const int k = (int)(phase >> 26);
        const int32_t c = fe.trig_cos[k];
        const int32_t s = fe.trig_sin[k];
        int32_t x_i;
        int32_t x_q;
        int stage;

        /* Mixer */
        if (band->complex_input) {
            x_i = level_i * c + level_q * s;
            x_q = level_q * c - level_i * s;
        } else {
            x_i = level_l5 * c;
            x_q = -level_l5 * s;
        }

        /* Half-band chain */
        for (stage = 1; stage <= band->stages; stage++) {
            int32_t y_i;
            int32_t y_q;

            if (!hb_stage(&band->line[stage - 1], stage, count, x_i, x_q, &y_i, &y_q))
                break;
            x_i = y_i;
            x_q = y_q;
            if (stage == band->stages) {
                band->index = count >> stage;
                band->out_i = (short)x_i;
                band->out_q = (short)x_q;
                mask |= 1 << b;
            }
        }
    }
    return mask;
}

void kgm_fe_output(int band, unsigned long long *index, short *i, short *q)
{
    if (!band_ok(band))
        return;
    *index = fe.band[band].index;
    *i = fe.band[band].out_i;
    *q = fe.band[band].out_q;
}

int kgm_fe_errors(void)
{
    return fe.errors;
}

/* ==========================================================================
 * Mitigation
 * ========================================================================== */

/* The notch model (kg_notch_model.c) is linked only by the tests that enable
 * notches. Without it samples pass the notch slots unchanged. */
#pragma weak kgn_restart
#pragma weak kgn_sample

typedef struct {
    int blank_enable;
    int blank_threshold;
    int blank_hold;
    int scale_adaptive;
    int scale;
    int scale_low;
    int scale_high;
} mit_config_t;

typedef struct {
    mit_config_t       config;
    int                scale;
    int                hold;
    int                open;
    unsigned long long window;
    unsigned long long next;
    uint64_t           power_in;
    uint32_t           power_out;
    int                blank_count;
    int                big_count;
    unsigned           latch_power_in;
    unsigned           latch_power_out;
    int                latch_blank_count;
    int                latch_scale;
    int                windows;
} mit_band_t;

static struct {
    mit_band_t band[KGM_BANDS];
    int        errors;
} mit;

static void mit_clear_window(mit_band_t *band)
{
    band->power_in = 0;
    band->power_out = 0;
    band->blank_count = 0;
    band->big_count = 0;
}

void kgm_mit_config(int band, int blank_enable, int blank_threshold,
                    int blank_hold, int scale_adaptive, int scale,
                    int scale_low, int scale_high)
{
    mit_band_t *state;

    if (!band_ok(band))
        return;
    state = &mit.band[band];
    state->config.blank_enable = blank_enable != 0;
    state->config.blank_threshold = blank_threshold;
    state->config.blank_hold = blank_hold;
    state->config.scale_adaptive = scale_adaptive != 0;
    state->config.scale = scale & SCALE_MAX;
    state->config.scale_low = scale_low;
    state->config.scale_high = scale_high;
    if (!state->open)
        state->scale = state->config.scale;
}

void kgm_mit_restart(void)
{
    int b;

    for (b = 0; b < KGM_BANDS; b++) {
        mit_band_t *state = &mit.band[b];

        state->scale = state->config.scale;
        state->hold = 0;
        state->open = 0;
        state->windows = 0;
        mit_clear_window(state);
    }
    mit.errors = 0;
    if (kgn_restart)
        kgn_restart();
}

static int iabs(int value)
{
    return value < 0 ? -value : value;
}

static signed char requantize(int value, int scale)
{
    const int64_t scaled = shift_floor((int64_t)value * scale + REQ_ROUND, REQ_SHIFT);

    return (signed char)clamp64(scaled, -REQ_MAX, REQ_MAX);
}

int kgm_mit_push(int band, unsigned long long index, short i, short q,
                 signed char *i4, signed char *q4, signed char *blanked)
{
    mit_band_t *state;
    const mit_config_t *config;
    const int mag_i = iabs(i);
    const int mag_q = iabs(q);
    int magnitude;
    int exceeds;
    int blank;
    int scale;
    int out_i;
    int out_q;
    int notch_i;
    int notch_q;

    if (!band_ok(band))
        return 0;
    state = &mit.band[band];
    config = &state->config;

    /* Window bookkeeping */
    if (state->open && index != state->next) {
        mit.errors++;
        fprintf(stderr, "kg_model: mitigation band %d got index %llu, expected %llu\n",
                band, index, state->next);
    }
    if (!state->open || (index >> WINDOW_LOG2) != state->window) {
        if (state->open)
            mit_clear_window(state);
        state->window = index >> WINDOW_LOG2;
    }
    state->open = 1;
    state->next = index + 1;
    if (!config->scale_adaptive)
        state->scale = config->scale;
    scale = state->scale;

    /* Blanker */
    magnitude = (mag_i > mag_q ? mag_i : mag_q) + ((mag_i < mag_q ? mag_i : mag_q) >> 1);
    exceeds = magnitude > config->blank_threshold;
    blank = 0;
    if (config->blank_enable) {
        blank = exceeds || state->hold > 0;
        if (exceeds)
            state->hold = config->blank_hold;
        else if (state->hold > 0)
            state->hold--;
    } else {
        state->hold = 0;
    }

    /* Notches, when the notch model is linked */
    notch_i = i;
    notch_q = q;
    if (kgn_sample)
        kgn_sample(band, index, blank, &notch_i, &notch_q);

    /* Requantizer */
    out_i = blank ? 0 : requantize(notch_i, scale);
    out_q = blank ? 0 : requantize(notch_q, scale);
    *i4 = (signed char)out_i;
    *q4 = (signed char)out_q;
    *blanked = (signed char)blank;

    /* Statistics */
    state->power_in += (uint64_t)((int64_t)i * i + (int64_t)q * q);
    state->power_out += (uint32_t)(out_i * out_i + out_q * out_q);
    state->blank_count += blank;
    state->big_count += (iabs(out_i) >= REQ_BIG) + (iabs(out_q) >= REQ_BIG);

    if ((index & (WINDOW_SIZE - 1)) != WINDOW_SIZE - 1)
        return 0;

    /* Window end */
    state->latch_power_in = (unsigned)(state->power_in >> WINDOW_LOG2);
    state->latch_power_out = state->power_out;
    state->latch_blank_count = state->blank_count;
    state->latch_scale = scale;
    state->windows++;

    if (config->scale_adaptive) {
        const int step = (scale >> 4) | 1;

        if (state->big_count > config->scale_high)
            state->scale = scale - step < 1 ? 1 : scale - step;
        else if (state->big_count < config->scale_low)
            state->scale = scale + step > SCALE_MAX ? SCALE_MAX : scale + step;
    }
    mit_clear_window(state);
    state->window = (index >> WINDOW_LOG2) + 1;
    return 1;
}

void kgm_mit_window(int band, unsigned *power_in, unsigned *power_out,
                    int *blank_count, int *scale)
{
    if (!band_ok(band))
        return;
    *power_in = mit.band[band].latch_power_in;
    *power_out = mit.band[band].latch_power_out;
    *blank_count = mit.band[band].latch_blank_count;
    *scale = mit.band[band].latch_scale;
}

int kgm_mit_windows(int band)
{
    return band_ok(band) ? mit.band[band].windows : 0;
}

int kgm_mit_errors(void)
{
    return mit.errors;
}

/* ==========================================================================
 * ADC histograms and AGC
 * ========================================================================== */

static struct {
    int                log2;
    unsigned long long c0;
    int                valid;
    unsigned           bins[KGM_CONVERTERS][HIST_BINS];
    unsigned           latched[KGM_CONVERTERS][HIST_BINS];
    int                sequence;
    int                agc_loop[KGM_PATHS];
    int                agc_manual[KGM_PATHS];
    int                agc_low[KGM_PATHS];
    int                agc_high[KGM_PATHS];
    int                agc_step[KGM_PATHS];
    int                agc_gain[KGM_PATHS];
    int                ready;
} hist;

/* Defaults on first use, so nothing depends on the order of the calls */
static void hist_defaults(void)
{
    if (hist.ready)
        return;
    hist.log2 = HIST_LOG2_MIN;
    hist.agc_loop[KGM_PATH_L1] = 1;
    hist.agc_loop[KGM_PATH_L5] = 1;
    hist.agc_gain[KGM_PATH_L1] = GAIN_RESET;
    hist.agc_gain[KGM_PATH_L5] = GAIN_RESET;
    hist.ready = 1;
}

void kgm_hist_config(int log2)
{
    hist_defaults();
    hist.log2 = (int)clamp64(log2, HIST_LOG2_MIN, HIST_LOG2_MAX);
}

void kgm_hist_restart(unsigned long long c0)
{
    hist_defaults();
    hist.c0 = c0;
    hist.valid = 0;
    hist.sequence = 0;
    memset(hist.bins, 0, sizeof(hist.bins));
}

void kgm_agc_config(int path, int loop, int manual, int low, int high, int step)
{
    hist_defaults();
    if (path < 0 || path >= KGM_PATHS)
        return;
    hist.agc_loop[path] = loop != 0;
    hist.agc_manual[path] = manual & GAIN_MAX;
    hist.agc_low[path] = low;
    hist.agc_high[path] = high;
    hist.agc_step[path] = step;
}

void kgm_agc_reset(void)
{
    hist_defaults();
    hist.agc_gain[KGM_PATH_L1] = GAIN_RESET;
    hist.agc_gain[KGM_PATH_L5] = GAIN_RESET;
}

void kgm_agc_set(int path, int gain)
{
    hist_defaults();
    if (path < 0 || path >= KGM_PATHS)
        return;
    hist.agc_gain[path] = (int)clamp64(gain, 0, GAIN_MAX);
}

int kgm_agc_gain(int path)
{
    hist_defaults();
    if (path < 0 || path >= KGM_PATHS)
        return 0;
    return hist.agc_loop[path] ? hist.agc_gain[path] : hist.agc_manual[path];
}

static uint64_t outer_codes(const unsigned *bins)
{
    return (uint64_t)bins[0] + bins[1] + bins[2] + bins[3] + bins[12] + bins[13] +
           bins[14] + bins[15];
}

static void agc_update(int path, uint64_t outer, uint64_t samples)
{
    int gain = hist.agc_gain[path];

    if (outer * 65536u > (uint64_t)hist.agc_high[path] * samples)
        gain -= hist.agc_step[path];
    else if (outer * 65536u < (uint64_t)hist.agc_low[path] * samples)
        gain += hist.agc_step[path];
    hist.agc_gain[path] = (int)clamp64(gain, 0, GAIN_MAX);
}

int kgm_hist_push(unsigned long long count, unsigned char code_i,
                  unsigned char code_q, unsigned char code_l5)
{
    unsigned long long size;

    hist_defaults();
    size = 1ULL << hist.log2;
    if ((count & (size - 1)) == 0) {
        memset(hist.bins, 0, sizeof(hist.bins));
        hist.valid = count >= hist.c0;
    }
    hist.bins[KGM_CONV_L1_I][code_i & 15]++;
    hist.bins[KGM_CONV_L1_Q][code_q & 15]++;
    hist.bins[KGM_CONV_L5][code_l5 & 15]++;

    if ((count & (size - 1)) != size - 1 || !hist.valid)
        return 0;

    memcpy(hist.latched, hist.bins, sizeof(hist.bins));
    hist.sequence++;
    agc_update(KGM_PATH_L1,
               outer_codes(hist.bins[KGM_CONV_L1_I]) + outer_codes(hist.bins[KGM_CONV_L1_Q]),
               2 * size);
    agc_update(KGM_PATH_L5, outer_codes(hist.bins[KGM_CONV_L5]), size);
    hist.valid = 0;
    return 1;
}

unsigned kgm_hist_bin(int converter, int code)
{
    if (converter < 0 || converter >= KGM_CONVERTERS || code < 0 || code >= HIST_BINS)
        return 0;
    return hist.latched[converter][code];
}

int kgm_hist_sequence(void)
{
    return hist.sequence;
}
