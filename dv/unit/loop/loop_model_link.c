/* ============================================================================
 * loop_model_link.c : loop testbench access to the C reference model
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#include "../../model/kg_loop_model.h"

#define CHANNELS      128
#define CONFIG_WORDS  26
#define RECORD_WORDS  16
#define KIND_DUMP     1

/* Configuration words the model reads at a START */
#define WORD_CTRL               0
#define WORD_TAPS_EARLY         14
#define WORD_TAPS_LATE          15
#define WORD_START_CODE_RATE    20
#define WORD_START_CARRIER_RATE 21
#define WORD_AIDING             22
#define WORD_TONG               23
#define WORD_TONG_THRESHOLD     24
#define WORD_BUMP               25

static kgl_state_t state[CHANNELS];
static uint32_t config[CHANNELS][CONFIG_WORDS];

void lmod_reset(void)
{
    kgl_reset();
    memset(state, 0, sizeof(state));
    memset(config, 0, sizeof(config));
}

void lmod_table(int entry, int word, int value)
{
    kgl_bw_write(entry, word, (unsigned)value);
}

void lmod_config(int ch, int data_enable, int bandwidth, int very_early, int very_late,
                 int start_code, int start_carrier, int aiding, int tong, int tong_threshold,
                 int bump, int mode)
{
    uint32_t *words = config[ch & (CHANNELS - 1)];

    memset(words, 0, CONFIG_WORDS * sizeof(uint32_t));
    words[WORD_CTRL] = ((uint32_t)(data_enable & 1) << 4) | ((uint32_t)(mode & 3) << 7) |
                       ((uint32_t)(bandwidth & 15) << 16);
    words[WORD_TAPS_EARLY] = (uint32_t)very_early & 0xFFFFu;
    words[WORD_TAPS_LATE] = ((uint32_t)very_late & 0xFFFFu) << 16;
    words[WORD_START_CODE_RATE] = (uint32_t)start_code;
    words[WORD_START_CARRIER_RATE] = (uint32_t)start_carrier;
    words[WORD_AIDING] = (uint32_t)aiding;
    words[WORD_TONG] = (uint32_t)tong;
    words[WORD_TONG_THRESHOLD] = (uint32_t)tong_threshold;
    words[WORD_BUMP] = (uint32_t)bump;
}

/* One record in stream order. For a dump, out holds: [0] rates given,
 * [1] carrier rate, [2] code rate, the accumulators after the dump as low
 * and high words, [3] [4] c, [5] [6] a, [7] [8] v, and [9] the DLL
 * discriminator. */
void lmod_record(const int *words, int *out)
{
    uint32_t record[RECORD_WORDS];
    int channel = (words[0] >> 6) & (CHANNELS - 1);
    kgl_state_t *s = &state[channel];
    int mode, phase, dll, rates, carrier, slew_valid, slew;
    unsigned code;
    long long prompt;

    memset(out, 0, 10 * sizeof(int));
    for (int index = 0; index < RECORD_WORDS; index++)
        record[index] = (uint32_t)words[index];
    kgl_record(s, config[channel], record, 0);
    if ((record[0] & 15u) != KIND_DUMP || !s->set_up)
        return;
    if (!kgl_dump_figures(channel, record[1], &mode, &phase, &dll, &prompt, &rates, &carrier,
                          &code, &slew_valid, &slew))
        return;
    out[0] = rates;
    out[1] = carrier;
    out[2] = (int)code;
    out[3] = (int)(uint32_t)s->c;
    out[4] = (int)(s->c >> 32);
    out[5] = (int)(uint32_t)s->a;
    out[6] = (int)(s->a >> 32);
    out[7] = (int)(uint32_t)s->v;
    out[8] = (int)(s->v >> 32);
    out[9] = dll;
}

/* Updates so far in which a, v or c was held at its 48-bit limit */
void lmod_saturations(int *a, int *v, int *c)
{
    kgl_saturation_counts(a, v, c);
}
