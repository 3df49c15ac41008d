/* ==========================================================================
 * kg_signal.c : seeded GNSS signal and jammer synthesis
 * ========================================================================== */

#include "kg_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define TWO_PI        6.28318530717958647692
#define GAIN_NOMINAL  128
#define GAIN_MAX      255
#define NOISE_DEFAULT 3.0
#define LAW_DEFAULT   0.25
#define CODE_DEFAULT  1023
#define BIT_DEFAULT   20
#define LFSR_MAX      14
#define LFSR_MASK     0x3FFFu
#define ADC_CODES     16
#define ADC_MID       8

/* CBOC(6,1,1/11) weights of the BOC(1,1) and BOC(6,1) subcarriers */
#define CBOC_ALPHA 0.95346258924559231   /* sqrt(10/11) */
#define CBOC_BETA  0.30151134457776363   /* sqrt(1/11) */
#define HALF_POWER 0.70710678118654752   /* 1/sqrt(2) */

/* ==========================================================================
 * Generator
 * ========================================================================== */

typedef struct {
    uint64_t state[4];
    int      spare_ready;
    double   spare;
} generator_t;

static uint64_t splitmix(uint64_t *x)
{
    uint64_t z = (*x += 0x9E3779B97F4A7C15ULL);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static void generator_seed(generator_t *gen, uint64_t seed)
{
    int k;

    for (k = 0; k < 4; k++)
        gen->state[k] = splitmix(&seed);
    gen->spare_ready = 0;
    gen->spare = 0.0;
}

static uint64_t generator_next(generator_t *gen)
{
    uint64_t *s = gen->state;
    const uint64_t result = rotl(s[1] * 5, 7) * 9;
    const uint64_t t = s[1] << 17;

    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotl(s[3], 45);
    return result;
}

/* Uniform in (0, 1) */
static double generator_uniform(generator_t *gen)
{
    return ((double)(generator_next(gen) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

/* Standard normal by Box-Muller, pairs cached */
static double generator_normal(generator_t *gen)
{
    double radius;
    double angle;

    if (gen->spare_ready) {
        gen->spare_ready = 0;
        return gen->spare;
    }
    radius = sqrt(-2.0 * log(generator_uniform(gen)));
    angle = TWO_PI * generator_uniform(gen);
    gen->spare = radius * sin(angle);
    gen->spare_ready = 1;
    return radius * cos(angle);
}

/* Stateless hash, for data bits that do not depend on call order */
static uint64_t hash64(uint64_t key)
{
    return splitmix(&key);
}

/* ==========================================================================
 * State
 * ========================================================================== */

typedef struct {
    int           enabled;
    int           length;
    unsigned char chips[KGM_CODE_MAX];
    int           lfsr_stages;
    unsigned      lfsr_feedback[2];
    unsigned      lfsr_output[2];
    unsigned      lfsr_init[2];
    int           secondary_length;
    unsigned char secondary[KGM_SECONDARY_MAX];
} component_t;

typedef struct {
    int         path;
    double      if_hz;
    double      doppler_hz;
    double      rate_hz_s;
    double      rf_hz;
    double      chip_hz;
    double      delay_chips;
    double      cn0_dbhz;
    double      amplitude;
    double      start_phase;
    int         modulation;
    int         periods_per_bit;
    uint64_t    bit_key;
    component_t component[2];
} satellite_t;

typedef struct {
    int    path;
    int    kind;
    double freq_hz;
    double sweep_hz_s;
    double amplitude;
    double start_phase;
    long long period;
    long long width;
    long long offset;
} jammer_t;

static struct {
    int                ready;
    generator_t        gen;
    unsigned long long time;
    double             sigma[KGM_PATHS];
    int                gain[KGM_PATHS];
    double             law;
    int                satellites;
    satellite_t        sat[KGM_SATS_MAX];
    int                jammers;
    jammer_t           jam[KGM_JAMMERS_MAX];
} sig;

static int sat_ok(int sat)
{
    if (sat >= 0 && sat < sig.satellites)
        return 1;
    fprintf(stderr, "kg_signal: satellite %d does not exist\n", sat);
    return 0;
}

static int component_ok(int component)
{
    if (component == KGM_COMP_DATA || component == KGM_COMP_PILOT)
        return 1;
    fprintf(stderr, "kg_signal: component %d out of range\n", component);
    return 0;
}

/* Complex path: C = A^2 against N0 = 2 sigma^2 / fs. Real path: C = A^2 / 2
 * against the same N0, because real noise of variance sigma^2 fills fs / 2. */
static void sat_amplitude(satellite_t *sat)
{
    const double cn0 = pow(10.0, sat->cn0_dbhz / 10.0);
    const double sigma = sig.sigma[sat->path];

    if (sat->path == KGM_PATH_L1)
        sat->amplitude = sigma * sqrt(2.0 * cn0 / KGM_ADC_RATE_HZ);
    else
        sat->amplitude = 2.0 * sigma * sqrt(cn0 / KGM_ADC_RATE_HZ);
}

/* ==========================================================================
 * Set-up
 * ========================================================================== */

void kgm_sig_init(unsigned long long seed)
{
    memset(&sig, 0, sizeof(sig));
    generator_seed(&sig.gen, seed);
    sig.sigma[KGM_PATH_L1] = NOISE_DEFAULT;
    sig.sigma[KGM_PATH_L5] = NOISE_DEFAULT;
    sig.gain[KGM_PATH_L1] = GAIN_NOMINAL;
    sig.gain[KGM_PATH_L5] = GAIN_NOMINAL;
    sig.law = LAW_DEFAULT;
    sig.ready = 1;
}

/* Seed 0 when a test forgets kgm_sig_init, because a zero xoshiro state
 * would give nothing but zeros. */
static void sig_ready(void)
{
    if (!sig.ready)
        kgm_sig_init(0);
}

void kgm_sig_noise(int path, double sigma)
{
    int k;

    sig_ready();
    if (path < 0 || path >= KGM_PATHS)
        return;
    sig.sigma[path] = sigma;
    for (k = 0; k < sig.satellites; k++)
        if (sig.sat[k].path == path)
            sat_amplitude(&sig.sat[k]);
}

void kgm_sig_gain(int path, int word)
{
    if (path < 0 || path >= KGM_PATHS)
        return;
    sig.gain[path] = word < 0 ? 0 : (word > GAIN_MAX ? GAIN_MAX : word);
}

void kgm_sig_gain_law(double db_per_step)
{
    sig.law = db_per_step;
}

unsigned kgm_sig_random(void)
{
    sig_ready();
    return (unsigned)(generator_next(&sig.gen) >> 32);
}

void kgm_sig_sat_memory_code(int sat, int component, int length)
{
    component_t *comp;
    int k;

    if (!sat_ok(sat) || !component_ok(component))
        return;
    comp = &sig.sat[sat].component[component];
    if (length < 1 || length > KGM_CODE_MAX) {
        fprintf(stderr, "kg_signal: code length %d out of range\n", length);
        return;
    }
    comp->enabled = 1;
    comp->length = length;
    comp->lfsr_stages = 0;
    for (k = 0; k < length; k++)
        comp->chips[k] = (unsigned char)(generator_next(&sig.gen) >> 63);
}

static unsigned parity(unsigned x)
{
    x ^= x >> 16;
    x ^= x >> 8;
    x ^= x >> 4;
    x ^= x >> 2;
    x ^= x >> 1;
    return x & 1u;
}

void kgm_sig_sat_lfsr(int sat, int component, int stages, unsigned feedback1,
                      unsigned output1, unsigned init1, unsigned feedback2,
                      unsigned output2, unsigned init2, int length)
{
    component_t *comp;
    unsigned mask;
    unsigned feedback[2];
    unsigned output[2];
    unsigned state[2];
    int r;
    int k;

    if (!sat_ok(sat) || !component_ok(component))
        return;
    if (stages < 1 || stages > LFSR_MAX || length < 1 || length > KGM_CODE_MAX) {
        fprintf(stderr, "kg_signal: LFSR of %d stages and %d chips out of range\n",
                stages, length);
        return;
    }
    comp = &sig.sat[sat].component[component];
    mask = (1u << stages) - 1u;
    feedback[0] = feedback1 & mask;
    feedback[1] = feedback2 & mask;
    output[0] = output1 & mask;
    output[1] = output2 & mask;
    state[0] = init1 & mask;
    state[1] = init2 & mask;

    /* Random replacements, each feedback with its top stage */
    for (r = 0; r < 2; r++) {
        if (feedback[r] == 0)
            feedback[r] = ((unsigned)generator_next(&sig.gen) & mask) | (1u << (stages - 1));
        while (output[r] == 0)
            output[r] = (unsigned)generator_next(&sig.gen) & mask;
        while (state[r] == 0)
            state[r] = (unsigned)generator_next(&sig.gen) & mask;
    }

    comp->enabled = 1;
    comp->length = length;
    comp->lfsr_stages = stages;
    for (r = 0; r < 2; r++) {
        comp->lfsr_feedback[r] = feedback[r];
        comp->lfsr_output[r] = output[r];
        comp->lfsr_init[r] = state[r];
    }

    for (k = 0; k < length; k++) {
        comp->chips[k] = (unsigned char)(parity(state[0] & output[0]) ^
                                         parity(state[1] & output[1]));
        for (r = 0; r < 2; r++)
            state[r] = ((state[r] << 1) | parity(state[r] & feedback[r])) & LFSR_MASK;
    }
}

void kgm_sig_sat_lfsr_get(int sat, int component, unsigned *feedback1,
                          unsigned *output1, unsigned *init1, unsigned *feedback2,
                          unsigned *output2, unsigned *init2)
{
    const component_t *comp;

    if (!sat_ok(sat) || !component_ok(component))
        return;
    comp = &sig.sat[sat].component[component];
    *feedback1 = comp->lfsr_feedback[0];
    *output1 = comp->lfsr_output[0];
    *init1 = comp->lfsr_init[0];
    *feedback2 = comp->lfsr_feedback[1];
    *output2 = comp->lfsr_output[1];
    *init2 = comp->lfsr_init[1];
}

void kgm_sig_sat_secondary(int sat, int component, int length,
                           unsigned long long bits_low,
                           unsigned long long bits_high)
{
    component_t *comp;
    int k;

    if (!sat_ok(sat) || !component_ok(component))
        return;
    if (length < 0 || length > KGM_SECONDARY_MAX) {
        fprintf(stderr, "kg_signal: secondary length %d out of range\n", length);
        return;
    }
    comp = &sig.sat[sat].component[component];
    comp->secondary_length = length;
    for (k = 0; k < length; k++) {
        const unsigned long long word = k < 64 ? bits_low : bits_high;

        comp->secondary[k] = (unsigned char)((word >> (k & 63)) & 1u);
    }
}

void kgm_sig_sat_data(int sat, int periods_per_bit)
{
    if (!sat_ok(sat))
        return;
    sig.sat[sat].periods_per_bit = periods_per_bit < 0 ? 0 : periods_per_bit;
}

int kgm_sig_add_sat(int path, double if_hz, double doppler_hz, double rate_hz_s,
                    double rf_hz, double chip_hz, double delay_chips,
                    double cn0_dbhz, int modulation)
{
    satellite_t *sat;
    int number;

    sig_ready();
    if (sig.satellites >= KGM_SATS_MAX || path < 0 || path >= KGM_PATHS ||
        modulation < KGM_MOD_BPSK || modulation > KGM_MOD_CBOC || rf_hz <= 0.0) {
        fprintf(stderr, "kg_signal: satellite refused\n");
        return -1;
    }
    number = sig.satellites++;
    sat = &sig.sat[number];
    memset(sat, 0, sizeof(*sat));
    sat->path = path;
    sat->if_hz = if_hz;
    sat->doppler_hz = doppler_hz;
    sat->rate_hz_s = rate_hz_s;
    sat->rf_hz = rf_hz;
    sat->chip_hz = chip_hz;
    sat->delay_chips = delay_chips;
    sat->cn0_dbhz = cn0_dbhz;
    sat->modulation = modulation;
    sat->periods_per_bit = BIT_DEFAULT;
    sat->start_phase = generator_uniform(&sig.gen);
    sat->bit_key = generator_next(&sig.gen);
    sat_amplitude(sat);
    kgm_sig_sat_memory_code(number, KGM_COMP_DATA, CODE_DEFAULT);
    return number;
}

int kgm_sig_add_jammer(int path, int kind, double freq_hz, double amplitude,
                       int period_samples, int width_samples, int offset_samples)
{
    jammer_t *jam;

    sig_ready();
    if (sig.jammers >= KGM_JAMMERS_MAX || path < 0 || path >= KGM_PATHS ||
        kind < KGM_JAM_CW || kind > KGM_JAM_PULSED_NOISE ||
        (kind != KGM_JAM_CW && period_samples < 1)) {
        fprintf(stderr, "kg_signal: jammer refused\n");
        return -1;
    }
    jam = &sig.jam[sig.jammers];
    jam->path = path;
    jam->kind = kind;
    jam->freq_hz = freq_hz;
    jam->sweep_hz_s = 0.0;
    jam->amplitude = amplitude;
    jam->start_phase = generator_uniform(&sig.gen);
    jam->period = period_samples;
    jam->width = width_samples;
    jam->offset = offset_samples;
    return sig.jammers++;
}

void kgm_sig_jammer_sweep(int jammer, double rate_hz_s)
{
    if (jammer < 0 || jammer >= sig.jammers) {
        fprintf(stderr, "kg_signal: jammer %d out of range\n", jammer);
        return;
    }
    sig.jam[jammer].sweep_hz_s = rate_hz_s;
}

/* ==========================================================================
 * Queries
 * ========================================================================== */

int kgm_sig_sat_chip(int sat, int component, int k)
{
    const component_t *comp;

    if (!sat_ok(sat) || !component_ok(component))
        return 0;
    comp = &sig.sat[sat].component[component];
    if (k < 0 || k >= comp->length)
        return 0;
    return comp->chips[k];
}

int kgm_sig_sat_length(int sat, int component)
{
    if (!sat_ok(sat) || !component_ok(component))
        return 0;
    return sig.sat[sat].component[component].enabled ? sig.sat[sat].component[component].length
                                                      : 0;
}

int kgm_sig_sat_bit(int sat, long long k)
{
    if (!sat_ok(sat))
        return 0;
    return (int)(hash64(sig.sat[sat].bit_key ^ (uint64_t)k) & 1u);
}

double kgm_sig_sat_code_phase(int sat, unsigned long long n)
{
    const satellite_t *s;
    double t;

    if (!sat_ok(sat))
        return 0.0;
    s = &sig.sat[sat];
    t = (double)n / KGM_ADC_RATE_HZ;
    return s->delay_chips +
           s->chip_hz * (t + (s->doppler_hz * t + 0.5 * s->rate_hz_s * t * t) / s->rf_hz);
}

double kgm_sig_sat_carrier_phase(int sat, unsigned long long n)
{
    const satellite_t *s;
    double t;

    if (!sat_ok(sat))
        return 0.0;
    s = &sig.sat[sat];
    t = (double)n / KGM_ADC_RATE_HZ;
    return (s->if_hz + s->doppler_hz) * t + 0.5 * s->rate_hz_s * t * t;
}

/* ==========================================================================
 * Sample generation
 * ========================================================================== */

static double floor_mod(double x, double m)
{
    return x - m * floor(x / m);
}

/* Component value with code, secondary code, data bit and subcarrier.
 * Returns +-1 for BPSK and BOC(1,1), the CBOC combination otherwise. */
static double component_value(const satellite_t *sat, int component, double phase)
{
    const component_t *comp = &sat->component[component];
    const double length = (double)comp->length;
    const double period = floor(phase / length);
    const double within = phase - period * length;
    int chip_index = (int)floor(within);
    const double fraction = within - floor(within);
    double value;

    if (chip_index >= comp->length)
        chip_index = comp->length - 1;
    value = comp->chips[chip_index] ? -1.0 : 1.0;

    if (comp->secondary_length > 0) {
        const long long secondary = (long long)floor_mod(period, comp->secondary_length);

        if (comp->secondary[secondary])
            value = -value;
    }

    if (component == KGM_COMP_DATA && sat->periods_per_bit > 0) {
        const long long bit = (long long)floor(period / sat->periods_per_bit);

        if (kgm_sig_sat_bit((int)(sat - sig.sat), bit))
            value = -value;
    }

    if (sat->modulation == KGM_MOD_BOC11) {
        if (fraction >= 0.5)
            value = -value;
    } else if (sat->modulation == KGM_MOD_CBOC) {
        const double boc11 = fraction < 0.5 ? 1.0 : -1.0;
        const double boc61 = ((int)floor(fraction * 12.0) & 1) ? -1.0 : 1.0;

        if (component == KGM_COMP_DATA)
            value *= CBOC_ALPHA * boc11 + CBOC_BETA * boc61;
        else
            value *= CBOC_ALPHA * boc11 - CBOC_BETA * boc61;
    }
    return value;
}

static void satellite_sample(const satellite_t *sat, unsigned long long n, double *re,
                             double *im)
{
    const int number = (int)(sat - sig.sat);
    const double code = kgm_sig_sat_code_phase(number, n);
    const double cycles = kgm_sig_sat_carrier_phase(number, n) + sat->start_phase;
    const double angle = TWO_PI * (cycles - floor(cycles));
    const double data = component_value(sat, KGM_COMP_DATA, code);
    double base_re = data;
    double base_im = 0.0;

    if (sat->component[KGM_COMP_PILOT].enabled) {
        const double pilot = component_value(sat, KGM_COMP_PILOT, code);

        if (sat->modulation == KGM_MOD_CBOC) {
            base_re = HALF_POWER * (data - pilot);
        } else {
            base_re = HALF_POWER * data;
            base_im = HALF_POWER * pilot;
        }
    }

    *re = sat->amplitude * (base_re * cos(angle) - base_im * sin(angle));
    *im = sat->amplitude * (base_re * sin(angle) + base_im * cos(angle));
}

static int pulse_on(const jammer_t *jam, unsigned long long n)
{
    long long position;

    if (jam->kind == KGM_JAM_CW)
        return 1;
    position = ((long long)(n % (unsigned long long)jam->period) - jam->offset) % jam->period;
    if (position < 0)
        position += jam->period;
    return position < jam->width;
}

static unsigned char quantize(double level)
{
    const double code = floor(level / 2.0 + ADC_MID);

    if (code < 0.0)
        return 0;
    if (code > ADC_CODES - 1)
        return ADC_CODES - 1;
    return (unsigned char)code;
}

void kgm_sig_next(unsigned char *code_i, unsigned char *code_q, unsigned char *code_l5)
{
    const unsigned long long n = sig.time;
    const double t = (double)n / KGM_ADC_RATE_HZ;
    double l1_re;
    double l1_im;
    double l5;
    double scale;
    int k;

    sig_ready();
    /* Noise, drawn in a fixed order */
    l1_re = sig.sigma[KGM_PATH_L1] * generator_normal(&sig.gen);
    l1_im = sig.sigma[KGM_PATH_L1] * generator_normal(&sig.gen);
    l5 = sig.sigma[KGM_PATH_L5] * generator_normal(&sig.gen);

    /* Satellites */
    for (k = 0; k < sig.satellites; k++) {
        double re;
        double im;

        satellite_sample(&sig.sat[k], n, &re, &im);
        if (sig.sat[k].path == KGM_PATH_L1) {
            l1_re += re;
            l1_im += im;
        } else {
            l5 += re;
        }
    }

    /* Jammers */
    for (k = 0; k < sig.jammers; k++) {
        const jammer_t *jam = &sig.jam[k];
        double re = 0.0;
        double im = 0.0;

        if (jam->kind == KGM_JAM_PULSED_NOISE) {
            const double noise_re = generator_normal(&sig.gen);
            const double noise_im = generator_normal(&sig.gen);

            if (pulse_on(jam, n)) {
                re = jam->amplitude * noise_re;
                im = jam->amplitude * noise_im;
            }
        } else if (pulse_on(jam, n)) {
            const double cycles = (jam->freq_hz + 0.5 * jam->sweep_hz_s * t) * t + jam->start_phase;
            const double angle = TWO_PI * (cycles - floor(cycles));

            re = jam->amplitude * cos(angle);
            im = jam->amplitude * sin(angle);
        }
        if (jam->path == KGM_PATH_L1) {
            l1_re += re;
            l1_im += im;
        } else {
            l5 += re;
        }
    }

    /* Gain and 4-bit conversion */
    scale = pow(10.0, (sig.gain[KGM_PATH_L1] - GAIN_NOMINAL) * sig.law / 20.0);
    *code_i = quantize(scale * l1_re);
    *code_q = quantize(scale * l1_im);
    scale = pow(10.0, (sig.gain[KGM_PATH_L5] - GAIN_NOMINAL) * sig.law / 20.0);
    *code_l5 = quantize(scale * l5);

    sig.time = n + 1;
}

void kgm_sig_skip(unsigned long long n)
{
    sig.time += n;
}

unsigned long long kgm_sig_time(void)
{
    return sig.time;
}
