/* ==========================================================================
 * kg_channel.c : channel correlation and command reference model
 * ========================================================================== */

#include "kg_channel.h"
#include "kg_loop_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define BANDS          3
#define TAPS           6
#define TAP_VE         0
#define TAP_E          1
#define TAP_P          2
#define TAP_L          3
#define TAP_VL         4
#define TAP_DP         5
#define TAP_OFFSET_MAX 2048

#define QUEUE_DEPTH    256
#define CHECKPOINTS    16
#define RETIRED_LOG    256

#define CODEMEM_WORDS  4096
#define CODEMEM_BITS   (CODEMEM_WORDS * 128)
#define CODE_MAX       16383
#define SECONDARY_MAX  128

#define HISTORY_LOG2   18
#define HISTORY        (1 << HISTORY_LOG2)
#define BLOCK_SHIFT    10
#define INTACT_BLOCKS  7

#define TRIG_STEPS     64
#define TRIG_AMPL      31.0
#define ANGLE_STEPS    65536
#define CHIP_ONE       ((int64_t)1 << 32)
#define CHIP_STEP      ((int64_t)1 << 24)
#define TAP_BIAS       16

#define MOD_BPSK       0
#define MOD_BOC11      1
#define MOD_CBOC       2

#define DECISION_NONE  0
#define DECISION_APPLY 1
#define DECISION_LATE  2

/* Configuration word indexes */
#define WORD_CTRL               0
#define WORD_CODE               1
#define WORD_SECONDARY          2
#define WORD_SECONDARY_DATA     3
#define WORD_PILOT_LFSR1        4
#define WORD_DATA_LFSR1         8
#define WORD_PILOT_BASE         12
#define WORD_DATA_BASE          13
#define WORD_TAPS_EARLY         14
#define WORD_TAPS_LATE          15
#define WORD_START_FRACTION     16
#define WORD_START_CHIP         17
#define WORD_START_CARRIER      18
#define WORD_START_CYCLES       19
#define WORD_START_CODE_RATE    20
#define WORD_START_CARRIER_RATE 21

static const uint32_t config_mask[KGC_CONFIG_WORDS] = {
    0x00FF03FFu, 0x00FF3FFFu, 0x0FFFFFFFu, 0x00000FFFu,
    0x3FFF3FFFu, 0x00003FFFu, 0x3FFF3FFFu, 0x00003FFFu,
    0x3FFF3FFFu, 0x00003FFFu, 0x3FFF3FFFu, 0x00003FFFu,
    0x0007FFFFu, 0x0007FFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFF7F3FFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0x000000FFu};

static const int band_decimation[BANDS] = {4, 8, 2};
static const int band_min_chips[BANDS]  = {512, 256, 512};
static const uint32_t band_max_rate[BANDS] = {0x80000000u, 0x40000000u,
                                              0x80000000u};

/* ==========================================================================
 * Types
 * ========================================================================== */

typedef struct {
    unsigned long long serial;
    unsigned           opcode;
    unsigned           argument;
    unsigned           tag;
    uint32_t           epoch;
    uint32_t           low;
    uint32_t           high;
    int                decision;
    int                confirmed;
} command_t;

/* Code and carrier state as it stands before sample n is correlated */
typedef struct {
    unsigned long long n;
    uint32_t           epoch;
    int                m;
    int                j;
    int                k_pilot;
    int                k_data;
    uint32_t           fraction;
    uint64_t           carrier;
    uint32_t           code_rate;
    int32_t            carrier_rate;
    int                lengthened;
    int                taps[4];
} phase_t;

typedef struct {
    uint32_t           epoch;
    uint32_t           acc[TAPS][2];
    double             prompt[2];
    uint32_t           count;
    unsigned long long last;
    unsigned           flags;
} sums_t;

/* Everything a rollback restores */
typedef struct {
    int                active;
    int                boundary;
    int                dump_pending;
    int                have_newest;
    uint32_t           newest_epoch;
    unsigned long long stop_next;
    int                stop_reason;
    phase_t            phase;
    sums_t             sums;
    sums_t             ended;
    int                queue_count;
    command_t          queue[QUEUE_DEPTH];
    kgl_state_t        loop;
} run_t;

/* Taken when an epoch end is found, before its dump and updates */
typedef struct {
    uint32_t           epoch;
    unsigned long long begin;
    unsigned long long seq;
    run_t              pre;
    phase_t            post;
    int                post_valid;
} checkpoint_t;

/* A record is known by its kind and key: the epoch of a dump, the serial
 * of a command status, 0 for a channel stop. */
typedef struct {
    unsigned long long seq;
    int                processing;
    uint32_t           words[KGC_RECORD_WORDS];
    int                is_dump;
    double             prompt[2];
    unsigned long long key;
    int                order_reported;
} record_t;

/* A record the caller has taken, kept while a rollback can reach it */
typedef struct {
    unsigned long long seq;
    unsigned long long key;
    uint32_t           words[KGC_RECORD_WORDS];
} taken_t;

typedef struct {
    taken_t           *items;
    size_t             count;
    size_t             capacity;
} taken_list_t;

typedef struct {
    unsigned long long serial;
    unsigned long long seq;
    unsigned           tag;
    int                status;
    int                confirmed;
} retired_t;

typedef struct {
    uint32_t           config[KGC_CONFIG_WORDS];
    int                started;
    uint32_t           last_epoch;
    unsigned long long start_index;
    int                start_judged;
    int                start_whole;

    /* Fixed for a run */
    int                band;
    int                length;
    int                periods;
    int                pilot_secondary_length;
    int                data_secondary_length;
    int                modulation;
    int                data_enable;
    int                dump_enable;
    uint8_t            pilot_code[CODE_MAX];
    uint8_t            data_code[CODE_MAX];
    uint8_t            pilot_secondary_chips[SECONDARY_MAX];
    uint8_t            data_secondary_chips[SECONDARY_MAX];

    run_t              run;
    checkpoint_t       checkpoints[CHECKPOINTS];
    int                checkpoint_first;
    int                checkpoint_count;

    record_t          *records;
    size_t             record_head;
    size_t             record_tail;
    size_t             record_capacity;
    unsigned long long tic_latest;
    int                tic_answered;
    double             last_prompt[2];

    retired_t          retired[RETIRED_LOG];
    int                retired_next;
    int                retired_count;

    /* Records taken since the oldest checkpoint, and those a rollback
     * undid, which the rerun must make again word for word */
    taken_list_t       taken;
    taken_list_t       replay;
} channel_t;

typedef struct {
    int                have;
    unsigned long long first;
    unsigned long long newest;
    int8_t             i[HISTORY];
    int8_t             q[HISTORY];
    uint8_t            blanked[HISTORY];
} history_t;

static struct {
    int                ready;
    int                num_channels;
    int                trig_cos[TRIG_STEPS];
    int                trig_sin[TRIG_STEPS];
    double             coarse_cos[ANGLE_STEPS];
    double             coarse_sin[ANGLE_STEPS];
    double             fine_cos[ANGLE_STEPS];
    double             fine_sin[ANGLE_STEPS];
    uint32_t           codemem[CODEMEM_WORDS][4];
    channel_t         *channel;
    history_t          history[BANDS];
    unsigned long long next_seq;
    unsigned long long next_serial;
    int                errors;
} model;

/* ==========================================================================
 * Helpers
 * ========================================================================== */

static void model_error(const char *text, int channel)
{
    model.errors++;
    fprintf(stderr, "kg_channel: channel %d: %s\n", channel, text);
}

static int64_t floor_div(int64_t a, int64_t b)
{
    int64_t q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0)))
        q--;
    return q;
}

static int64_t floor_mod(int64_t a, int64_t b)
{
    return a - floor_div(a, b) * b;
}

/* Epoch numbers are taken modulo 2^32 and compared by the sign of their
 * 32-bit difference. */
static int32_t epoch_diff(uint32_t a, uint32_t b)
{
    return (int32_t)(a - b);
}

static int parity14(uint32_t value)
{
    int bits = 0;
    value &= 0x3FFFu;
    while (value) {
        bits ^= 1;
        value &= value - 1;
    }
    return bits;
}

static int offset16(uint32_t value)
{
    return (int)(int16_t)(uint16_t)(value & 0xFFFFu);
}

static int codemem_bit(uint32_t bit)
{
    bit &= CODEMEM_BITS - 1;
    return (int)((model.codemem[bit >> 7][(bit >> 5) & 3] >> (bit & 31)) & 1u);
}

static void model_init(void)
{
    const double pi = 3.14159265358979323846;
    int k;

    if (model.ready)
        return;
    for (k = 0; k < TRIG_STEPS; k++) {
        model.trig_cos[k] = (int)lround(TRIG_AMPL * cos(2.0 * pi * k / TRIG_STEPS));
        model.trig_sin[k] = (int)lround(TRIG_AMPL * sin(2.0 * pi * k / TRIG_STEPS));
    }

    /* Exact angle of a 32-bit phase from its upper and lower halves */
    for (k = 0; k < ANGLE_STEPS; k++) {
        model.coarse_cos[k] = cos(2.0 * pi * k / 65536.0);
        model.coarse_sin[k] = sin(2.0 * pi * k / 65536.0);
        model.fine_cos[k] = cos(2.0 * pi * k / 4294967296.0);
        model.fine_sin[k] = sin(2.0 * pi * k / 4294967296.0);
    }
    model.channel = (channel_t *)calloc(KGC_CHANNELS_MAX, sizeof(channel_t));
    if (!model.channel) {
        fprintf(stderr, "kg_channel: out of memory\n");
        exit(2);
    }
    model.num_channels = KGC_CHANNELS_MAX;
    model.ready = 1;
}

static channel_t *channel_get(int channel)
{
    model_init();
    if (channel < 0 || channel >= KGC_CHANNELS_MAX) {
        model_error("channel number out of range", channel);
        return NULL;
    }
    return &model.channel[channel];
}

static int channel_number(const channel_t *ch)
{
    return (int)(ch - model.channel);
}

/* ==========================================================================
 * Records
 * ========================================================================== */

static void taken_add(taken_list_t *list, unsigned long long seq,
                      const record_t *record)
{
    taken_t *entry;

    if (list->count == list->capacity) {
        size_t capacity = list->capacity ? 2 * list->capacity : 64;
        taken_t *grown = (taken_t *)realloc(list->items, capacity * sizeof(taken_t));
        if (!grown) {
            fprintf(stderr, "kg_channel: out of memory\n");
            exit(2);
        }
        list->items = grown;
        list->capacity = capacity;
    }
    entry = &list->items[list->count++];
    entry->seq = seq;
    entry->key = record->key;
    memcpy(entry->words, record->words, sizeof(entry->words));
}

static void taken_remove(taken_list_t *list, size_t index)
{
    memmove(&list->items[index], &list->items[index + 1],
            (list->count - index - 1) * sizeof(taken_t));
    list->count--;
}

static int record_kind_of(const uint32_t *words)
{
    return (int)(words[0] & 15u);
}

static const char *kind_name(int kind)
{
    switch (kind) {
    case KGC_KIND_DUMP:
        return "dump";
    case KGC_KIND_STATUS:
        return "status";
    case KGC_KIND_STOP:
        return "channel stop";
    default:
        return "record";
    }
}

static void record_print(const char *what, const uint32_t *words)
{
    int w;

    fprintf(stderr, "kg_channel:   %-6s", what);
    for (w = 0; w < KGC_RECORD_WORDS; w++)
        fprintf(stderr, " %08x", words[w]);
    fprintf(stderr, "\n");
}

/* A rerun after a rollback remakes the records the caller took already.
 * Such a record is not queued again, because the hardware wrote it once,
 * and it must come out as it was taken. */
static int replay_match(channel_t *ch, const record_t *record)
{
    int kind = record_kind_of(record->words);
    size_t k;

    for (k = 0; k < ch->replay.count; k++) {
        const taken_t *entry = &ch->replay.items[k];
        char text[160];

        if (record_kind_of(entry->words) != kind || entry->key != record->key)
            continue;
        if (memcmp(entry->words, record->words, sizeof(entry->words)) != 0) {
            snprintf(text, sizeof(text),
                     "after the outcome the hardware reported, the %s for epoch %u "
                     "differs from the one taken already from the ring",
                     kind_name(kind), kind == KGC_KIND_DUMP ? record->words[1]
                                                            : record->words[2]);
            model_error(text, channel_number(ch));
            record_print("taken", entry->words);
            record_print("rerun", record->words);
        }
        taken_remove(&ch->replay, k);
        taken_add(&ch->taken, record->seq, record);
        return 1;
    }
    return 0;
}

/* Records a rerun did not make again, reported once the channel stops */
static void replay_leftover(channel_t *ch)
{
    size_t k;

    for (k = 0; k < ch->replay.count; k++) {
        const taken_t *entry = &ch->replay.items[k];
        char text[160];
        int kind = record_kind_of(entry->words);

        snprintf(text, sizeof(text),
                 "a %s taken from the ring (epoch %u) is not made again after the "
                 "outcome or stop the hardware reported",
                 kind_name(kind), kind == KGC_KIND_DUMP ? entry->words[1] : entry->words[2]);
        model_error(text, channel_number(ch));
        record_print("taken", entry->words);
    }
    ch->replay.count = 0;
}

static void record_add(channel_t *ch, record_t *draft)
{
    draft->seq = model.next_seq++;
    if (draft->processing && replay_match(ch, draft))
        return;

    if (ch->record_tail == ch->record_capacity) {
        size_t live = ch->record_tail - ch->record_head;
        if (ch->record_head > 0) {
            memmove(ch->records, ch->records + ch->record_head,
                    live * sizeof(record_t));
        }
        ch->record_head = 0;
        ch->record_tail = live;
        if (live == ch->record_capacity) {
            size_t capacity = ch->record_capacity ? 2 * ch->record_capacity : 64;
            record_t *grown = (record_t *)realloc(ch->records, capacity * sizeof(record_t));
            if (!grown) {
                fprintf(stderr, "kg_channel: out of memory\n");
                exit(2);
            }
            ch->records = grown;
            ch->record_capacity = capacity;
        }
    }
    ch->records[ch->record_tail++] = *draft;
}

static uint32_t header(const channel_t *ch, int kind, int band)
{
    return (uint32_t)kind | ((uint32_t)(band & 3) << 4) |
           ((uint32_t)channel_number(ch) << 6);
}

/* A BAND of 3 is refused at START and reads as sub-band 0 in records */
static int configured_band(const channel_t *ch)
{
    int band = (int)(ch->config[WORD_CTRL] & 3u);

    return band == 3 ? 0 : band;
}

/* The loop model (kg_loop_model.c) is linked only by the tests that need
 * it. Without it the PHASE_LOCK flag stays clear and no loop update is
 * made, so a channel that enters tracking or Tong mode is an error. */
#pragma weak kgl_record
#pragma weak kgl_boundary

static void loop_record(channel_t *ch, uint32_t *words, unsigned argument)
{
    unsigned opcode = (words[0] >> 24) & 15u;
    unsigned mode = opcode == KGC_CMD_START ? (ch->config[WORD_CTRL] >> 7) & 3u : argument;

    if (kgl_record) {
        kgl_record(&ch->run.loop, ch->config, words, argument);
        return;
    }
    if ((words[0] & 0x00FF000Fu) == KGC_KIND_STATUS &&
        (opcode == KGC_CMD_START || opcode == KGC_CMD_LOOP_MODE) && (mode == 1 || mode == 2))
        model_error("tracking or Tong mode without the loop model linked", channel_number(ch));
}

static void retire_log(channel_t *ch, const command_t *c, int status,
                       unsigned long long seq)
{
    retired_t *entry = &ch->retired[ch->retired_next];

    entry->serial = c->serial;
    entry->seq = seq;
    entry->tag = c->tag;
    entry->status = status;
    entry->confirmed = c->confirmed;
    ch->retired_next = (ch->retired_next + 1) % RETIRED_LOG;
    if (ch->retired_count < RETIRED_LOG)
        ch->retired_count++;
}

static void emit_status(channel_t *ch, const command_t *c, int status,
                        int processing, int band)
{
    record_t record;

    memset(&record, 0, sizeof(record));
    record.processing = processing;
    record.key = c->serial;
    record.words[0] = header(ch, KGC_KIND_STATUS, band) |
                      ((uint32_t)status << 16) | ((uint32_t)(c->opcode & 15u) << 24);
    record.words[1] = c->tag & 0xFFu;
    record.words[2] = c->epoch;
    record.words[3] = c->low;
    record.words[4] = c->high;
    loop_record(ch, record.words, c->argument);
    record_add(ch, &record);
    if (processing)
        retire_log(ch, c, status, record.seq);
}

static void emit_stop(channel_t *ch, int reason, uint32_t epoch,
                      unsigned long long next, int processing)
{
    record_t record;

    memset(&record, 0, sizeof(record));
    record.processing = processing;
    record.words[0] = header(ch, KGC_KIND_STOP, ch->band) | ((uint32_t)reason << 16);
    record.words[2] = epoch;
    record.words[3] = (uint32_t)next;
    record.words[4] = (uint32_t)(next >> 32);
    loop_record(ch, record.words, 0);
    record_add(ch, &record);
}

static void emit_dump(channel_t *ch, const sums_t *sums)
{
    record_t record;
    int t;

    memset(&record, 0, sizeof(record));
    record.processing = 1;
    record.key = sums->epoch;
    record.words[0] = header(ch, KGC_KIND_DUMP, ch->band) | ((uint32_t)sums->flags << 16);
    record.words[1] = sums->epoch;
    record.words[2] = (sums->count & 0xFFFFFFu) | ((uint32_t)(sums->last & 0xFFu) << 24);
    record.words[3] = (uint32_t)(sums->last >> 8);
    for (t = 0; t < TAPS; t++) {
        record.words[4 + 2 * t] = sums->acc[t][0];
        record.words[5 + 2 * t] = sums->acc[t][1];
    }
    record.is_dump = 1;
    record.prompt[0] = sums->prompt[0];
    record.prompt[1] = sums->prompt[1];

    /* The loop runs on dumps that are not written */
    loop_record(ch, record.words, 0);
    if (!ch->dump_enable)
        return;
    record_add(ch, &record);
}

/* Retires every queued command with STOPPED, after the channel-stop record */
static void stop_channel(channel_t *ch, int reason, uint32_t epoch,
                         unsigned long long next)
{
    run_t *run = &ch->run;
    int i;

    emit_stop(ch, reason, epoch, next, 1);
    for (i = 0; i < run->queue_count; i++)
        emit_status(ch, &run->queue[i], KGC_STATUS_STOPPED, 1, ch->band);
    run->queue_count = 0;
    run->active = 0;
    run->boundary = 0;
    run->dump_pending = 0;
    run->stop_next = next;
    run->stop_reason = reason;
    replay_leftover(ch);
}

/* ==========================================================================
 * Checkpoints and rollback
 * ========================================================================== */

static checkpoint_t *checkpoint_at(channel_t *ch, int position)
{
    return &ch->checkpoints[(ch->checkpoint_first + position) % CHECKPOINTS];
}

/* Taken records older than every checkpoint are out of reach of a rollback */
static void taken_prune(channel_t *ch)
{
    unsigned long long oldest = checkpoint_at(ch, 0)->seq;
    size_t from;
    size_t to = 0;

    for (from = 0; from < ch->taken.count; from++) {
        if (ch->taken.items[from].seq >= oldest)
            ch->taken.items[to++] = ch->taken.items[from];
    }
    ch->taken.count = to;
}

static void checkpoint_add(channel_t *ch)
{
    checkpoint_t *entry;

    if (ch->checkpoint_count == CHECKPOINTS) {
        ch->checkpoint_first = (ch->checkpoint_first + 1) % CHECKPOINTS;
        ch->checkpoint_count--;
        taken_prune(ch);
    }
    entry = checkpoint_at(ch, ch->checkpoint_count++);
    entry->epoch = ch->run.phase.epoch;
    entry->begin = ch->run.phase.n;
    entry->seq = model.next_seq;
    entry->pre = ch->run;
    entry->post_valid = 0;
}

static void rollback(channel_t *ch, int position)
{
    checkpoint_t *entry = checkpoint_at(ch, position);
    size_t from;
    size_t to;
    int count;
    int i;

    if (ch->tic_answered && ch->tic_latest >= entry->begin) {
        model_error("a TIC latch answered already is undone by a late command",
                    channel_number(ch));
    }

    /* Records taken already, which the rerun must make again */
    to = 0;
    for (from = 0; from < ch->taken.count; from++) {
        const taken_t *taken = &ch->taken.items[from];
        record_t record;
        if (taken->seq < entry->seq) {
            ch->taken.items[to++] = *taken;
            continue;
        }
        memcpy(record.words, taken->words, sizeof(record.words));
        record.key = taken->key;
        taken_add(&ch->replay, taken->seq, &record);
    }
    ch->taken.count = to;

    /* Records not taken yet */
    to = ch->record_head;
    for (from = ch->record_head; from < ch->record_tail; from++) {
        const record_t *record = &ch->records[from];
        if (record->processing && record->seq >= entry->seq)
            continue;
        ch->records[to++] = *record;
    }
    ch->record_tail = to;

    /* Retirements of the undone samples */
    count = ch->retired_count;
    for (i = 0; i < count; i++) {
        int slot = (ch->retired_next - 1 - i + 2 * RETIRED_LOG) % RETIRED_LOG;
        if (ch->retired[slot].seq < entry->seq)
            break;
        ch->retired_count--;
    }
    ch->retired_next = (ch->retired_next - (count - ch->retired_count) +
                        RETIRED_LOG) % RETIRED_LOG;

    ch->run = entry->pre;
    entry->post_valid = 0;
    ch->checkpoint_count = position + 1;
}

static int checkpoint_find_epoch(channel_t *ch, uint32_t epoch)
{
    int position;

    for (position = ch->checkpoint_count - 1; position >= 0; position--) {
        if (checkpoint_at(ch, position)->epoch == epoch)
            return position;
    }
    return -1;
}

static int checkpoint_find_sample(channel_t *ch, unsigned long long n)
{
    int position;

    for (position = ch->checkpoint_count - 1; position >= 0; position--) {
        if (checkpoint_at(ch, position)->begin <= n)
            return position;
    }
    return -1;
}

/* ==========================================================================
 * Codes and replicas
 * ========================================================================== */

static void lfsr_code(uint8_t *chips, int length, const uint32_t *words)
{
    uint32_t feedback1 = words[0] & 0x3FFFu;
    uint32_t output1 = (words[0] >> 16) & 0x3FFFu;
    uint32_t r1 = words[1] & 0x3FFFu;
    uint32_t feedback2 = words[2] & 0x3FFFu;
    uint32_t output2 = (words[2] >> 16) & 0x3FFFu;
    uint32_t r2 = words[3] & 0x3FFFu;
    int j;

    for (j = 0; j < length; j++) {
        chips[j] = (uint8_t)(parity14(r1 & output1) ^ parity14(r2 & output2));
        r1 = ((r1 << 1) & 0x3FFFu) | (uint32_t)parity14(r1 & feedback1);
        r2 = ((r2 << 1) & 0x3FFFu) | (uint32_t)parity14(r2 & feedback2);
    }
}

static void memory_code(uint8_t *chips, int length, uint32_t base)
{
    int j;

    for (j = 0; j < length; j++)
        chips[j] = (uint8_t)codemem_bit(base + (uint32_t)j);
}

static void secondary_code(uint8_t *chips, int length, uint32_t word)
{
    int k;

    for (k = 0; k < length; k++)
        chips[k] = (uint8_t)codemem_bit((word & 0xFFFu) * 128u + (uint32_t)k);
}

static int replica(const channel_t *ch, const phase_t *phase, int offset, int data)
{
    const uint8_t *primary = data ? ch->data_code : ch->pilot_code;
    const uint8_t *secondary = data ? ch->data_secondary_chips : ch->pilot_secondary_chips;
    int secondary_length = data ? ch->data_secondary_length : ch->pilot_secondary_length;
    int64_t position = (int64_t)phase->fraction + (int64_t)offset * CHIP_STEP;
    uint64_t biased = (uint64_t)(position + TAP_BIAS * CHIP_ONE);
    uint32_t g = (uint32_t)biased;
    int index = phase->j + (int)(biased >> 32) - TAP_BIAS;
    int k = data ? phase->k_data : phase->k_pilot;

    /* A tap is at most nine chips from the prompt, so a few steps reach
     * the period it falls in, even on the shortest codes. */
    while (index < 0) {
        index += ch->length;
        k = k == 0 ? secondary_length - 1 : k - 1;
    }
    while (index >= ch->length) {
        index -= ch->length;
        k = k + 1 == secondary_length ? 0 : k + 1;
    }
    int code = (primary[index] ^ secondary[k]) ? -1 : 1;
    int sc1 = g < 0x80000000u ? 1 : -1;
    int sc6 = ((((uint64_t)g * 12u) >> 32) & 1u) ? -1 : 1;

    switch (ch->modulation) {
    case MOD_BOC11:
        return code * sc1;
    case MOD_CBOC:
        return data ? code * (3 * sc1 + sc6) : code * (3 * sc1 - sc6);
    default:
        return code;
    }
}

/* ==========================================================================
 * Code phase and carrier
 * ========================================================================== */

static int epoch_end_period(const channel_t *ch, const phase_t *phase)
{
    return phase->lengthened ? 2 * ch->periods : ch->periods;
}

/* One chip on. Returns 1 when the epoch ended. */
static int chip_advance(const channel_t *ch, phase_t *phase, int may_end)
{
    phase->j++;
    if (phase->j < ch->length)
        return 0;
    phase->j = 0;
    phase->k_pilot = (phase->k_pilot + 1) % ch->pilot_secondary_length;
    phase->k_data = (phase->k_data + 1) % ch->data_secondary_length;
    phase->m++;
    if (!may_end || phase->m < epoch_end_period(ch, phase))
        return 0;
    phase->m = 0;
    phase->epoch++;
    phase->lengthened = 0;
    return 1;
}

/* From sample n to n + 1. Returns 1 when n + 1 starts a new epoch. */
static int phase_advance(const channel_t *ch, phase_t *phase)
{
    uint64_t sum = (uint64_t)phase->fraction + phase->code_rate;
    int ended = 0;

    phase->fraction = (uint32_t)sum;
    if (sum >> 32)
        ended = chip_advance(ch, phase, 1);
    phase->carrier += (uint64_t)(int64_t)phase->carrier_rate;
    phase->n++;
    return ended;
}

static void apply_slew(const channel_t *ch, phase_t *phase, uint32_t value, int at_start)
{
    int64_t slew = (int32_t)value;
    int64_t whole = floor_div(slew, 256);
    int64_t part = slew - 256 * whole;
    int64_t length = ch->length;
    int64_t epoch_chips = length * ch->periods;
    int64_t target = (int64_t)phase->m * length + phase->j + whole;
    int64_t wraps = floor_div(phase->j + whole, length);
    int64_t grid = floor_mod(target, epoch_chips);
    int64_t remaining;
    int fractional;
    uint64_t fraction;

    phase->m = (int)(grid / length);
    phase->j = (int)(grid % length);
    phase->k_pilot = (int)floor_mod(phase->k_pilot + wraps, ch->pilot_secondary_length);
    phase->k_data = (int)floor_mod(phase->k_data + wraps, ch->data_secondary_length);

    /* A nonzero start fraction counts as a nonzero s_f at the start */
    remaining = epoch_chips - grid;
    fractional = part != 0 || (at_start && phase->fraction != 0);
    phase->lengthened = remaining < band_min_chips[ch->band] ||
                        (remaining == band_min_chips[ch->band] && fractional);

    fraction = (uint64_t)phase->fraction + ((uint64_t)part << 24);
    phase->fraction = (uint32_t)fraction;
    if (fraction >> 32)
        chip_advance(ch, phase, 0);
}

/* ==========================================================================
 * Correlation
 * ========================================================================== */

static void correlate(channel_t *ch, int si, int sq, int blanked)
{
    run_t *run = &ch->run;
    phase_t *phase = &run->phase;
    sums_t *sums = &run->sums;
    int k = (int)(((uint32_t)phase->carrier) >> 26);
    int wi = si * model.trig_cos[k] + sq * model.trig_sin[k];
    int wq = sq * model.trig_cos[k] - si * model.trig_sin[k];
    int offsets[5];
    uint32_t theta = (uint32_t)phase->carrier;
    double coarse_cos = model.coarse_cos[theta >> 16];
    double coarse_sin = model.coarse_sin[theta >> 16];
    double fine_cos = model.fine_cos[theta & 0xFFFFu];
    double fine_sin = model.fine_sin[theta & 0xFFFFu];
    double cos_theta = coarse_cos * fine_cos - coarse_sin * fine_sin;
    double sin_theta = coarse_sin * fine_cos + coarse_cos * fine_sin;
    int prompt = 0;
    int t;

    offsets[TAP_VE] = phase->taps[0];
    offsets[TAP_E] = phase->taps[1];
    offsets[TAP_P] = 0;
    offsets[TAP_L] = phase->taps[2];
    offsets[TAP_VL] = phase->taps[3];
    for (t = 0; t < TAPS; t++) {
        int r;
        if (t == TAP_DP)
            r = ch->data_enable ? replica(ch, phase, 0, 1) : 0;
        else
            r = replica(ch, phase, offsets[t], 0);
        if (t == TAP_P)
            prompt = r;
        sums->acc[t][0] += (uint32_t)(wi * r);
        sums->acc[t][1] += (uint32_t)(wq * r);
    }

    sums->prompt[0] += TRIG_AMPL * prompt * (si * cos_theta + sq * sin_theta);
    sums->prompt[1] += TRIG_AMPL * prompt * (sq * cos_theta - si * sin_theta);
    sums->epoch = phase->epoch;
    sums->count++;
    sums->last = phase->n;
    (void)blanked;
}

/* ==========================================================================
 * Epoch boundary
 * ========================================================================== */

/* Applies the commands of the epoch that starts at the current sample.
 * Returns 0 when the channel must wait (an unsettled command or a stop). */
static int apply_boundary(channel_t *ch)
{
    run_t *run = &ch->run;
    phase_t *phase = &run->phase;
    uint32_t epoch = phase->epoch;
    int stop = 0;
    int keep = 0;
    int have_code_rate = 0;
    int have_carrier_rate = 0;
    int have_taps = 0;
    int have_slew = 0;
    uint32_t code_rate = 0;
    uint32_t carrier_rate = 0;
    uint32_t taps_early = 0;
    uint32_t taps_late = 0;
    uint32_t slew = 0;
    int i;

    for (i = 0; i < run->queue_count; i++) {
        const command_t *c = &run->queue[i];
        if (c->epoch != epoch)
            continue;
        if (c->decision == DECISION_NONE)
            return 0;
        if (c->decision == DECISION_APPLY && c->opcode == KGC_CMD_STOP)
            stop = 1;
    }

    if (run->dump_pending) {
        if (stop)
            run->ended.flags |= KGC_FLAG_FINAL;
        emit_dump(ch, &run->ended);
        run->dump_pending = 0;
    }

    /* Statuses in queue order */
    for (i = 0; i < run->queue_count; i++) {
        command_t c = run->queue[i];
        if (epoch_diff(c.epoch, epoch) > 0) {
            run->queue[keep++] = c;
            continue;
        }
        if (epoch_diff(c.epoch, epoch) < 0 || c.decision != DECISION_APPLY) {
            emit_status(ch, &c, KGC_STATUS_LATE, 1, ch->band);
            continue;
        }
        switch (c.opcode) {
        case KGC_CMD_CODE_RATE:
            have_code_rate = 1;
            code_rate = c.low;
            break;
        case KGC_CMD_CARRIER_RATE:
            have_carrier_rate = 1;
            carrier_rate = c.low;
            break;
        case KGC_CMD_SLEW:
            have_slew = 1;
            slew = c.low;
            break;
        case KGC_CMD_TAP_OFFSETS:
            have_taps = 1;
            taps_early = c.low;
            taps_late = c.high;
            break;
        default:
            break;
        }
        emit_status(ch, &c, KGC_STATUS_APPLIED, 1, ch->band);
    }
    run->queue_count = keep;

    if (stop) {
        stop_channel(ch, KGC_STOP_COMMAND, epoch, phase->n);
        return 0;
    }

    /* Loop update of the epoch, under the commands of its type */
    if (kgl_boundary)
        run->sums.flags |= kgl_boundary(&run->loop, epoch, &have_code_rate, &code_rate,
                                        &have_carrier_rate, &carrier_rate, &have_slew, &slew);

    /* Updates */
    if (have_code_rate)
        phase->code_rate = code_rate;
    if (have_carrier_rate)
        phase->carrier_rate = (int32_t)carrier_rate;
    if (have_code_rate || have_carrier_rate)
        run->sums.flags |= KGC_FLAG_RATE;
    if (have_taps) {
        phase->taps[0] = offset16(taps_early);
        phase->taps[1] = offset16(taps_early >> 16);
        phase->taps[2] = offset16(taps_late);
        phase->taps[3] = offset16(taps_late >> 16);
    }
    if (have_slew) {
        apply_slew(ch, phase, slew, (run->sums.flags & KGC_FLAG_FIRST) != 0);
        run->sums.flags |= KGC_FLAG_SLEW;
    }
    run->boundary = 0;

    if (ch->checkpoint_count > 0) {
        checkpoint_t *last = checkpoint_at(ch, ch->checkpoint_count - 1);
        if (last->epoch == epoch && last->begin == phase->n) {
            last->post = *phase;
            last->post_valid = 1;
        }
    }
    return 1;
}

/* ==========================================================================
 * Sample loop
 * ========================================================================== */

static unsigned long long history_oldest(const history_t *history)
{
    unsigned long long window = history->newest + 1 >= HISTORY
                                    ? history->newest + 1 - HISTORY
                                    : 0;
    return history->first > window ? history->first : window;
}

/* The start sample must lie in a block of the ring's intact window */
static int start_intact(const channel_t *ch, const history_t *history)
{
    long long block = (long long)(ch->start_index >> BLOCK_SHIFT);
    long long first_block = (long long)((history->first + 1023) >> BLOCK_SHIFT);
    long long newest_block = (long long)((history->newest + 1) >> BLOCK_SHIFT) - 1;

    if (block < first_block)
        return 0;
    if (block <= newest_block && block < newest_block - (INTACT_BLOCKS - 1))
        return 0;
    return 1;
}

/* One sample of a channel, below `limit`. Returns 1 when it was taken. */
static int channel_step(channel_t *ch, unsigned long long limit)
{
    run_t *run = &ch->run;
    const history_t *history = &model.history[ch->band];
    unsigned long long n = run->phase.n;
    size_t slot;

    if (!run->active || n >= limit)
        return 0;
    if (!history->have || n > history->newest)
        return 0;
    /* The window is judged once, when the model first reaches the start
     * sample. A wait there for an outcome must not move it. */
    if (!run->have_newest && n == ch->start_index) {
        if (!ch->start_judged) {
            ch->start_whole = start_intact(ch, history);
            ch->start_judged = 1;
        }
        if (!ch->start_whole) {
            stop_channel(ch, KGC_STOP_OVERRUN, run->phase.epoch, n);
            return 0;
        }
    }
    if (n < history_oldest(history)) {
        model_error("samples no longer held in the history (the channel waited "
                    "too long for an outcome)", channel_number(ch));
        run->active = 0;
        return 0;
    }
    if (run->boundary && !apply_boundary(ch))
        return 0;

    slot = (size_t)(n & (HISTORY - 1));
    correlate(ch, history->i[slot], history->q[slot], history->blanked[slot]);
    run->have_newest = 1;
    run->newest_epoch = run->phase.epoch;

    if (phase_advance(ch, &run->phase)) {
        run->ended = run->sums;
        memset(&run->sums, 0, sizeof(run->sums));
        run->boundary = 1;
        run->dump_pending = 1;
        checkpoint_add(ch);
    }
    return 1;
}

static void channel_run(channel_t *ch, unsigned long long limit)
{
    while (channel_step(ch, limit))
        ;
}

/* ==========================================================================
 * Start
 * ========================================================================== */

static int config_valid(const channel_t *ch)
{
    const uint32_t *w = ch->config;
    int band = (int)(w[WORD_CTRL] & 3u);
    int modulation = (int)((w[WORD_CTRL] >> 5) & 3u);
    int length = (int)(w[WORD_CODE] & 0x3FFFu);
    int periods = (int)((w[WORD_CODE] >> 16) & 0xFFu);
    int pilot_secondary_length = (int)(w[WORD_SECONDARY] & 0xFFu);
    int data_secondary_length = (int)((w[WORD_SECONDARY] >> 8) & 0xFFu);
    int chip = (int)(w[WORD_START_CHIP] & 0x3FFFu);
    int k = (int)((w[WORD_START_CHIP] >> 16) & 0x7Fu);
    int m = (int)((w[WORD_START_CHIP] >> 24) & 0xFFu);
    int t;

    if (length == 0 || periods == 0 || band == 3 || modulation == 3)
        return 0;
    if (pilot_secondary_length == 0 || pilot_secondary_length > SECONDARY_MAX)
        return 0;
    if (data_secondary_length == 0 || data_secondary_length > SECONDARY_MAX)
        return 0;
    if (chip >= length || m >= periods || k >= pilot_secondary_length)
        return 0;
    if (w[WORD_START_CODE_RATE] > band_max_rate[band])
        return 0;
    if ((long)length * periods < band_min_chips[band])
        return 0;
    for (t = 0; t < 4; t++) {
        int offset = offset16(w[WORD_TAPS_EARLY + t / 2] >> (16 * (t % 2)));
        if (offset < -TAP_OFFSET_MAX || offset > TAP_OFFSET_MAX)
            return 0;
    }
    return 1;
}

static void start_channel(channel_t *ch, const command_t *c)
{
    const uint32_t *w = ch->config;
    run_t *run = &ch->run;
    phase_t *phase = &run->phase;
    unsigned long long n0 = ((unsigned long long)c->high << 32) | c->low;
    long remaining;
    int m;
    int j;

    ch->started = 1;
    ch->start_index = n0;
    ch->start_judged = 0;
    ch->tic_answered = 0;
    ch->band = configured_band(ch);
    ch->checkpoint_count = 0;
    ch->checkpoint_first = 0;
    ch->taken.count = 0;
    ch->replay.count = 0;
    memset(run, 0, sizeof(*run));

    if (!config_valid(ch)) {
        emit_status(ch, c, KGC_STATUS_BAD_FIELD, 0, ch->band);
        emit_stop(ch, KGC_STOP_CONFIG, c->epoch, n0, 0);
        run->stop_next = n0;
        run->stop_reason = KGC_STOP_CONFIG;
        return;
    }

    ch->length = (int)(w[WORD_CODE] & 0x3FFFu);
    ch->periods = (int)((w[WORD_CODE] >> 16) & 0xFFu);
    ch->pilot_secondary_length = (int)(w[WORD_SECONDARY] & 0xFFu);
    ch->data_secondary_length = (int)((w[WORD_SECONDARY] >> 8) & 0xFFu);
    ch->modulation = (int)((w[WORD_CTRL] >> 5) & 3u);
    ch->data_enable = (int)((w[WORD_CTRL] >> 4) & 1u);
    ch->dump_enable = (int)((w[WORD_CTRL] >> 9) & 1u);

    if (w[WORD_CTRL] & 0x4u)
        memory_code(ch->pilot_code, ch->length, w[WORD_PILOT_BASE]);
    else
        lfsr_code(ch->pilot_code, ch->length, &w[WORD_PILOT_LFSR1]);
    if (w[WORD_CTRL] & 0x8u)
        memory_code(ch->data_code, ch->length, w[WORD_DATA_BASE]);
    else
        lfsr_code(ch->data_code, ch->length, &w[WORD_DATA_LFSR1]);
    secondary_code(ch->pilot_secondary_chips, ch->pilot_secondary_length, w[WORD_SECONDARY] >> 16);
    secondary_code(ch->data_secondary_chips, ch->data_secondary_length, w[WORD_SECONDARY_DATA]);

    m = (int)((w[WORD_START_CHIP] >> 24) & 0xFFu);
    j = (int)(w[WORD_START_CHIP] & 0x3FFFu);
    phase->n = n0;
    phase->epoch = c->epoch;
    phase->m = m;
    phase->j = j;
    phase->k_pilot = (int)((w[WORD_START_CHIP] >> 16) & 0x7Fu);
    phase->k_data = phase->k_pilot % ch->data_secondary_length;
    phase->fraction = w[WORD_START_FRACTION];
    phase->carrier = ((uint64_t)w[WORD_START_CYCLES] << 32) | w[WORD_START_CARRIER];
    phase->code_rate = w[WORD_START_CODE_RATE];
    phase->carrier_rate = (int32_t)w[WORD_START_CARRIER_RATE];
    remaining = (long)ch->length * ch->periods - ((long)m * ch->length + j);
    phase->lengthened = remaining < band_min_chips[ch->band] ||
                        (remaining == band_min_chips[ch->band] && phase->fraction != 0);
    phase->taps[0] = offset16(w[WORD_TAPS_EARLY]);
    phase->taps[1] = offset16(w[WORD_TAPS_EARLY] >> 16);
    phase->taps[2] = offset16(w[WORD_TAPS_LATE]);
    phase->taps[3] = offset16(w[WORD_TAPS_LATE] >> 16);

    run->active = 1;
    run->boundary = 1;
    run->sums.flags = KGC_FLAG_FIRST;
    emit_status(ch, c, KGC_STATUS_APPLIED, 0, ch->band);
    checkpoint_add(ch);
    channel_run(ch, ~0ULL);
}

/* ==========================================================================
 * Set-up entry points
 * ========================================================================== */

void kgm_chan_reset(void)
{
    int channels;
    int c;

    model_init();
    channels = model.num_channels;
    for (c = 0; c < KGC_CHANNELS_MAX; c++) {
        channel_t *ch = &model.channel[c];
        free(ch->records);
        free(ch->taken.items);
        free(ch->replay.items);
        memset(ch, 0, sizeof(*ch));
    }
    memset(model.codemem, 0, sizeof(model.codemem));
    memset(model.history, 0, sizeof(model.history));
    model.num_channels = channels;
    model.next_seq = 1;
    model.next_serial = 1;
    model.errors = 0;
}

void kgm_chan_channels(int count)
{
    model_init();
    if (count < 1 || count > KGC_CHANNELS_MAX) {
        model_error("channel count out of range", count);
        return;
    }
    model.num_channels = count;
}

void kgm_codemem_write(int word, unsigned w0, unsigned w1, unsigned w2,
                       unsigned w3)
{
    model_init();
    word &= CODEMEM_WORDS - 1;
    model.codemem[word][0] = w0;
    model.codemem[word][1] = w1;
    model.codemem[word][2] = w2;
    model.codemem[word][3] = w3;
}

void kgm_chan_config(int channel, int word, unsigned value)
{
    channel_t *ch = channel_get(channel);

    if (!ch || word < 0 || word >= KGC_CONFIG_WORDS)
        return;
    if (ch->run.active)
        return;
    ch->config[word] = value & config_mask[word];
}

/* ==========================================================================
 * Command entry points
 * ========================================================================== */

static int field_bad(const channel_t *ch, const command_t *c)
{
    int band = configured_band(ch);
    uint32_t max_rate = band_max_rate[band];
    int t;

    if (c->opcode < KGC_CMD_START || c->opcode > KGC_CMD_BANDWIDTH)
        return 1;
    if (c->opcode == KGC_CMD_LOOP_MODE ? c->argument > 3 : c->argument != 0)
        return 1;
    switch (c->opcode) {
    case KGC_CMD_CODE_RATE:
        return c->low > max_rate;
    case KGC_CMD_TAP_OFFSETS:
        for (t = 0; t < 4; t++) {
            uint32_t word = t < 2 ? c->low : c->high;
            int offset = offset16(word >> (16 * (t % 2)));
            if (offset < -TAP_OFFSET_MAX || offset > TAP_OFFSET_MAX)
                return 1;
        }
        return 0;
    case KGC_CMD_BANDWIDTH:
        return (c->low & 0xFFu) > 15u;
    default:
        return 0;
    }
}

static void queue_command(channel_t *ch, command_t *c)
{
    run_t *run = &ch->run;
    int position;

    /* The model runs ahead of the hardware, so a command two epochs past
     * the model's newest sample is also two past the hardware's and is
     * never late. Nearer ones wait for the hardware's outcome, and one for
     * an epoch the model has begun takes the model back to that boundary.
     * Before the first sample the newest epoch counts as e0 - 1, so a
     * command for the start epoch can be late as well. */
    if (!run->have_newest) {
        c->decision = epoch_diff(c->epoch, run->phase.epoch) > 0 ? DECISION_APPLY : DECISION_NONE;
    } else if (epoch_diff(c->epoch, run->newest_epoch) >= 2) {
        c->decision = DECISION_APPLY;
    } else if (epoch_diff(c->epoch, run->newest_epoch) > 0) {
        c->decision = DECISION_NONE;
    } else {
        position = checkpoint_find_epoch(ch, c->epoch);
        if (position >= 0) {
            rollback(ch, position);
            c->decision = DECISION_NONE;
        } else {
            c->decision = DECISION_LATE;
        }
    }

    if (run->queue_count >= QUEUE_DEPTH) {
        model_error("more than 256 commands queued", channel_number(ch));
        return;
    }
    run->queue[run->queue_count++] = *c;
    for (position = 0; position < ch->checkpoint_count; position++) {
        run_t *pre = &checkpoint_at(ch, position)->pre;
        if (pre->queue_count < QUEUE_DEPTH)
            pre->queue[pre->queue_count++] = *c;
    }
}

int kgm_chan_push(int channel, int opcode, int argument, int tag,
                  unsigned epoch, unsigned payload_low, unsigned payload_high)
{
    command_t c;
    channel_t *ch;
    int status = KGC_STATUS_APPLIED;

    model_init();
    memset(&c, 0, sizeof(c));
    c.serial = model.next_serial++;
    c.opcode = (unsigned)opcode & 15u;
    c.argument = (unsigned)argument & 15u;
    c.tag = (unsigned)tag & 0xFFu;
    c.epoch = epoch;
    c.low = payload_low;
    c.high = payload_high;
    ch = &model.channel[channel & 0x7F];

    /* Entry checks */
    if ((channel & 0x7F) >= model.num_channels)
        status = KGC_STATUS_BAD_CHANNEL;
    else if (field_bad(ch, &c))
        status = KGC_STATUS_BAD_FIELD;
    else if (c.opcode == KGC_CMD_START && ch->run.active)
        status = KGC_STATUS_NOT_IDLE;
    else if (c.opcode != KGC_CMD_START && !ch->run.active)
        status = KGC_STATUS_OUT_OF_ORDER;
    else if (c.opcode != KGC_CMD_START && epoch_diff(c.epoch, ch->last_epoch) < 0)
        status = KGC_STATUS_OUT_OF_ORDER;

    if (status != KGC_STATUS_APPLIED) {
        int band = status == KGC_STATUS_BAD_CHANNEL ? 0 : configured_band(ch);
        emit_status(ch, &c, status, 0, band);
        return status;
    }

    ch->last_epoch = c.epoch;
    if (c.opcode == KGC_CMD_START)
        start_channel(ch, &c);
    else
        queue_command(ch, &c);
    return 0;
}

/* Marks a command's reported outcome in the checkpoints as well, so that a
 * rollback keeps it */
static void confirm_checkpoints(channel_t *ch, unsigned long long serial, int decision)
{
    int position;
    int k;

    for (position = 0; position < ch->checkpoint_count; position++) {
        run_t *pre = &checkpoint_at(ch, position)->pre;
        for (k = 0; k < pre->queue_count; k++) {
            if (pre->queue[k].serial == serial) {
                pre->queue[k].decision = decision;
                pre->queue[k].confirmed = 1;
            }
        }
    }
}

static int settle(channel_t *ch, command_t *c, int applied)
{
    int want = c->decision == DECISION_APPLY;

    c->confirmed = 1;
    if (want != (applied != 0)) {
        model_error(applied ? "hardware applied a command the model found late"
                            : "hardware found late a command the model applied",
                    channel_number(ch));
    }
    return 1;
}

void kgm_chan_resolve(int channel, int tag, int applied)
{
    channel_t *ch = channel_get(channel);
    run_t *run;
    int i;

    if (!ch)
        return;
    run = &ch->run;
    tag &= 0xFF;

    for (i = 0; i < run->queue_count; i++) {
        command_t *c = &run->queue[i];
        if ((int)c->tag != tag || c->decision != DECISION_NONE)
            continue;
        c->decision = applied ? DECISION_APPLY : DECISION_LATE;
        c->confirmed = 1;
        confirm_checkpoints(ch, c->serial, c->decision);
        channel_run(ch, ~0ULL);
        return;
    }

    for (i = 0; i < run->queue_count; i++) {
        command_t *c = &run->queue[i];
        if ((int)c->tag == tag && !c->confirmed) {
            settle(ch, c, applied);
            confirm_checkpoints(ch, c->serial, c->decision);
            return;
        }
    }

    /* A STOPPED command has no outcome to report, and its tag can be used
     * again after the next START. */
    for (i = ch->retired_count; i > 0; i--) {
        retired_t *entry = &ch->retired[(ch->retired_next - i + RETIRED_LOG) % RETIRED_LOG];
        if ((int)entry->tag != tag || entry->confirmed || entry->status == KGC_STATUS_STOPPED)
            continue;
        entry->confirmed = 1;
        confirm_checkpoints(ch, entry->serial,
                            entry->status == KGC_STATUS_APPLIED ? DECISION_APPLY : DECISION_LATE);
        if ((entry->status == KGC_STATUS_APPLIED) != (applied != 0)) {
            model_error(entry->status == KGC_STATUS_APPLIED
                            ? "hardware found late a command the model applied"
                            : "hardware applied a command the model retired otherwise",
                        channel);
        }
        return;
    }
    model_error("outcome reported for a tag with no command waiting", channel);
}

int kgm_chan_queue_level(void)
{
    int level = 0;
    int c;

    model_init();
    for (c = 0; c < KGC_CHANNELS_MAX; c++)
        level += model.channel[c].run.queue_count;
    return level;
}

/* ==========================================================================
 * Sample entry points
 * ========================================================================== */

void kgm_band_sample_blanked(int band, unsigned long long index, int i, int q,
                             int blanked)
{
    history_t *history;
    size_t slot;
    int c;

    model_init();
    if (band < 0 || band >= BANDS) {
        model_error("band out of range", -1);
        return;
    }
    history = &model.history[band];

    if (history->have && index != history->newest + 1) {
        if (index <= history->newest) {
            model_error("band sample index repeated or out of order", -1);
            return;
        }
        for (c = 0; c < KGC_CHANNELS_MAX; c++) {
            const channel_t *ch = &model.channel[c];
            if (ch->run.active && ch->band == band && ch->run.phase.n < index) {
                model_error("band samples skipped that the channel needs", c);
            }
        }
        history->have = 0;
    }
    if (!history->have) {
        history->have = 1;
        history->first = index;
    }
    slot = (size_t)(index & (HISTORY - 1));
    history->i[slot] = (int8_t)i;
    history->q[slot] = (int8_t)q;
    history->blanked[slot] = (uint8_t)(blanked != 0);
    history->newest = index;

    for (c = 0; c < KGC_CHANNELS_MAX; c++) {
        channel_t *ch = &model.channel[c];
        if (ch->run.active && ch->band == band)
            channel_run(ch, ~0ULL);
    }
}

void kgm_band_sample(int band, unsigned long long index, int i, int q)
{
    kgm_band_sample_blanked(band, index, i, q, 0);
}

void kgm_chan_timebase(void)
{
    int band;
    int c;

    model_init();
    for (c = 0; c < KGC_CHANNELS_MAX; c++) {
        if (model.channel[c].run.active)
            model_error("timebase restart with the channel still active", c);
    }
    for (band = 0; band < BANDS; band++)
        model.history[band].have = 0;
}

/* ==========================================================================
 * Record entry points
 * ========================================================================== */

/* Gives record `index` of the channel's queue to the caller */
static void record_take(channel_t *ch, size_t index, unsigned *words16)
{
    record_t record = ch->records[index];
    int w;

    memmove(&ch->records[index], &ch->records[index + 1],
            (ch->record_tail - index - 1) * sizeof(record_t));
    ch->record_tail--;
    for (w = 0; w < KGC_RECORD_WORDS; w++)
        words16[w] = record.words[w];
    if (record.processing)
        taken_add(&ch->taken, record.seq, &record);
    if (record.is_dump) {
        ch->last_prompt[0] = record.prompt[0];
        ch->last_prompt[1] = record.prompt[1];
    }
}

static int status_applied(const record_t *record)
{
    unsigned opcode = (record->words[0] >> 24) & 15u;
    unsigned status = (record->words[0] >> 16) & 0xFFu;

    return record_kind_of(record->words) == KGC_KIND_STATUS &&
           status == KGC_STATUS_APPLIED && opcode != KGC_CMD_START;
}

int kgm_record_pop(unsigned *words16)
{
    channel_t *best = NULL;
    int c;

    model_init();
    for (c = 0; c < KGC_CHANNELS_MAX; c++) {
        channel_t *ch = &model.channel[c];
        if (ch->record_head == ch->record_tail)
            continue;
        if (!best || ch->records[ch->record_head].seq < best->records[best->record_head].seq)
            best = ch;
    }
    if (!best)
        return 0;
    record_take(best, best->record_head, words16);
    return channel_number(best) + 1;
}

int kgm_chan_record_pop(int channel, unsigned *words16)
{
    channel_t *ch = channel_get(channel);

    if (!ch || ch->record_head == ch->record_tail)
        return 0;
    record_take(ch, ch->record_head, words16);
    return 1;
}

int kgm_chan_take_next(int channel, unsigned *words16, int *applied_tag)
{
    channel_t *ch = channel_get(channel);
    size_t applied = 0;
    int have_applied = 0;
    size_t k;

    *applied_tag = -1;
    if (!ch)
        return 0;
    for (k = ch->record_head; k < ch->record_tail; k++) {
        record_t *record = &ch->records[k];

        if (record_kind_of(record->words) == KGC_KIND_STATUS) {
            if (!have_applied && status_applied(record) && !record->order_reported) {
                applied = k;
                have_applied = 1;
            }
            continue;
        }
        if (have_applied && record->is_dump) {
            ch->records[applied].order_reported = 1;
            *applied_tag = (int)(ch->records[applied].words[1] & 0xFFu);
        }
        record_take(ch, k, words16);
        return 1;
    }
    return 0;
}

int kgm_chan_take_status(int channel, int opcode, int tag, unsigned epoch,
                         unsigned *words16, int *ahead_kind, unsigned *ahead_epoch)
{
    channel_t *ch = channel_get(channel);
    size_t k;

    *ahead_kind = 0;
    *ahead_epoch = 0;
    if (!ch)
        return 0;
    for (k = ch->record_head; k < ch->record_tail; k++) {
        const record_t *record = &ch->records[k];
        int kind = record_kind_of(record->words);

        if (kind != KGC_KIND_STATUS) {
            if (*ahead_kind == 0) {
                *ahead_kind = kind;
                *ahead_epoch = kind == KGC_KIND_DUMP ? record->words[1] : record->words[2];
            }
            continue;
        }
        if ((int)((record->words[0] >> 24) & 15u) == (opcode & 15) &&
            (int)(record->words[1] & 0xFFu) == (tag & 0xFF) && record->words[2] == epoch) {
            record_take(ch, k, words16);
            return 1;
        }
    }
    *ahead_kind = 0;
    *ahead_epoch = 0;
    return 0;
}

void kgm_chan_prompt_double(int channel, double *i, double *q)
{
    channel_t *ch = channel_get(channel);

    *i = ch ? ch->last_prompt[0] : 0.0;
    *q = ch ? ch->last_prompt[1] : 0.0;
}

/* ==========================================================================
 * Stops reported by the hardware
 * ========================================================================== */

/* A channel that stops at the first sample of an epoch may already have
 * begun it, because the samples it correlated into the epoch in progress are
 * discarded. The commands of that epoch whose APPLIED or LATE status the
 * hardware reported before its stop record keep that outcome. */
static void retire_reported(channel_t *ch, uint32_t epoch)
{
    run_t *run = &ch->run;
    int keep = 0;
    int i;

    for (i = 0; i < run->queue_count; i++) {
        command_t c = run->queue[i];
        if (c.epoch != epoch || !c.confirmed || c.opcode == KGC_CMD_STOP) {
            run->queue[keep++] = c;
            continue;
        }
        emit_status(ch, &c, c.decision == DECISION_APPLY ? KGC_STATUS_APPLIED : KGC_STATUS_LATE,
                    1, ch->band);
    }
    run->queue_count = keep;
}

void kgm_chan_stop(int channel, int reason, unsigned long long next_index)
{
    channel_t *ch = channel_get(channel);
    run_t *run;
    int position;

    if (!ch)
        return;
    run = &ch->run;
    if (!run->active) {
        /* A start older than the intact window, which the model stopped
         * itself at the same sample */
        if (reason == run->stop_reason && next_index == run->stop_next)
            return;

        /* The model applies a STOP as soon as its samples are fed, while the
         * hardware can stop earlier on samples it never correlated: behind a
         * held ring, or in a block a restart left incomplete. Such a run is
         * taken back to the reported sample like an active one. */
        if (run->stop_reason != KGC_STOP_COMMAND || next_index >= run->stop_next) {
            model_error("stop reported for a channel the model has idle", channel);
            return;
        }
    }
    if (next_index < ch->start_index) {
        model_error("stop reported before the start sample", channel);
        return;
    }

    if (!run->active || run->phase.n > next_index) {
        int answered = ch->tic_answered && ch->tic_latest < next_index;

        position = checkpoint_find_sample(ch, next_index);
        if (position < 0) {
            model_error("stop sample older than the model's checkpoints", channel);
            return;
        }

        /* The rerun up to the stop sample repeats every state before it, so
         * TIC latches answered there still stand. */
        if (answered)
            ch->tic_answered = 0;
        rollback(ch, position);
        if (answered)
            ch->tic_answered = 1;
    }
    channel_run(ch, next_index);
    if (!run->active)
        return;
    if (run->phase.n != next_index) {
        model_error("model could not reach the reported stop sample", channel);
        return;
    }
    if (run->dump_pending) {
        emit_dump(ch, &run->ended);
        run->dump_pending = 0;
    }
    if (run->boundary)
        retire_reported(ch, run->phase.epoch);
    stop_channel(ch, reason, run->phase.epoch, next_index);
}

/* ==========================================================================
 * TIC
 * ========================================================================== */

int kgm_chan_tic(int channel, unsigned long long tic_count, unsigned *words16)
{
    channel_t *ch = channel_get(channel);
    const run_t *run;
    const checkpoint_t *entry;
    unsigned long long sample;
    phase_t phase;
    int position;

    memset(words16, 0, KGC_RECORD_WORDS * sizeof(unsigned));
    if (!ch || !ch->started)
        return 0;
    run = &ch->run;
    sample = tic_count / (unsigned long long)band_decimation[configured_band(ch)];
    if (sample < ch->start_index)
        return 0;

    words16[0] = header(ch, KGC_KIND_TIC_LATCH, ch->band);
    words16[1] = (uint32_t)tic_count;
    words16[2] = (uint32_t)(tic_count >> 32);

    /* Stopped at or before the TIC sample: not latched */
    if (!run->active && run->stop_next <= sample) {
        words16[0] |= 1u << 24;
        return 1;
    }

    position = checkpoint_find_sample(ch, sample);
    if (position < 0) {
        model_error("TIC sample older than the model's checkpoints", channel);
        return -1;
    }
    entry = checkpoint_at(ch, position);
    if (!entry->post_valid)
        return -1;
    phase = entry->post;
    while (phase.n < sample) {
        if (phase_advance(ch, &phase))
            return -1;
    }

    if (!ch->tic_answered || sample > ch->tic_latest)
        ch->tic_latest = sample;
    ch->tic_answered = 1;

    words16[3] = phase.epoch;
    words16[4] = ((uint32_t)phase.m & 0xFFu) | ((uint32_t)phase.j << 8) | ((uint32_t)phase.k_pilot << 24);
    words16[5] = phase.fraction;
    words16[6] = (uint32_t)phase.carrier;
    words16[7] = (uint32_t)(phase.carrier >> 32);
    words16[8] = phase.code_rate;
    words16[9] = (uint32_t)phase.carrier_rate;
    return 1;
}

int kgm_chan_tic_state(int channel, unsigned long long tic_count, unsigned *fields16)
{
    channel_t *ch = channel_get(channel);
    const run_t *run;
    const checkpoint_t *entry;
    unsigned long long sample;
    phase_t phase;
    int band;
    int position;

    memset(fields16, 0, KGC_RECORD_WORDS * sizeof(unsigned));
    if (!ch || !ch->started)
        return 0;
    run = &ch->run;
    band = ch->band == 3 ? 0 : ch->band;
    sample = tic_count / (unsigned long long)band_decimation[band];
    fields16[0] = (unsigned)band;
    fields16[1] = (uint32_t)ch->start_index;
    fields16[2] = (uint32_t)(ch->start_index >> 32);
    fields16[3] = (unsigned)run->active | 2u;
    if (sample < ch->start_index)
        return 0;

    if (!run->active && run->stop_next <= sample) {
        fields16[13] = (unsigned)run->stop_reason;
        fields16[14] = (uint32_t)run->stop_next;
        fields16[15] = (uint32_t)(run->stop_next >> 32);
        return 2;
    }
    if (run->active && sample >= run->phase.n)
        return -1;

    position = checkpoint_find_sample(ch, sample);
    if (position < 0) {
        model_error("TIC sample older than the model's checkpoints", channel);
        return -1;
    }
    entry = checkpoint_at(ch, position);
    if (!entry->post_valid)
        return -1;
    phase = entry->post;
    while (phase.n < sample) {
        if (phase_advance(ch, &phase))
            return -1;
    }

    if (!ch->tic_answered || sample > ch->tic_latest)
        ch->tic_latest = sample;
    ch->tic_answered = 1;

    fields16[4] = phase.epoch;
    fields16[5] = (unsigned)phase.m;
    fields16[6] = (unsigned)phase.j;
    fields16[7] = (unsigned)phase.k_pilot;
    fields16[8] = phase.fraction;
    fields16[9] = (uint32_t)phase.carrier;
    fields16[10] = (uint32_t)(phase.carrier >> 32);
    fields16[11] = phase.code_rate;
    fields16[12] = (uint32_t)phase.carrier_rate;
    return 1;
}

/* ==========================================================================
 * Status entry points
 * ========================================================================== */

int kgm_chan_active(int channel)
{
    channel_t *ch = channel_get(channel);

    return ch ? ch->run.active : 0;
}

int kgm_chan_rates_in_use(int channel, unsigned long long first,
                          unsigned long long last, unsigned code_rate,
                          unsigned carrier_rate)
{
    channel_t *ch = channel_get(channel);
    const run_t *run;
    int result = 4;
    int position;

    if (!ch || !ch->started || ch->checkpoint_count == 0)
        return 0;
    run = &ch->run;
    if (first < ch->start_index)
        first = ch->start_index;
    if (last < first)
        return 0;

    /* The rate of a stopped channel is not defined past its stop */
    if (!run->active && run->stop_next <= last)
        result = 0;
    if (checkpoint_at(ch, 0)->begin > first)
        result = 0;

    /* Each checkpoint holds the phase its epoch starts with */
    for (position = 0; position < ch->checkpoint_count; position++) {
        const checkpoint_t *entry = checkpoint_at(ch, position);
        unsigned long long end = position + 1 < ch->checkpoint_count
                                     ? checkpoint_at(ch, position + 1)->begin
                                     : ~0ULL;

        if (end <= first || entry->begin > last)
            continue;
        if (!entry->post_valid) {
            result &= ~4;
            continue;
        }
        if (entry->post.code_rate == code_rate)
            result |= 1;
        if ((uint32_t)entry->post.carrier_rate == carrier_rate)
            result |= 2;
    }
    return result;
}

int kgm_chan_errors(void)
{
    return model.errors;
}
