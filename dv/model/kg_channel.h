/* ==========================================================================
 * kg_channel.h : channel correlation model entry points over DPI-C
 * ========================================================================== */

#ifndef KG_CHANNEL_H
#define KG_CHANNEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* The SystemVerilog side is kg_channel_dpi.sv. Argument types follow the
 * DPI-C mapping: longint unsigned is unsigned long long, int unsigned is
 * unsigned, and a sized unpacked array of int unsigned is a pointer to its
 * first element. A record is sixteen 32-bit words, word 0 holding bits
 * [31:0] of the 64-byte record.
 *
 * The model has no clock. It correlates each sample as it arrives and
 * takes the hardware's word only where the outcome is free. For that to
 * hold, the caller must:
 *   - give every sub-band sample of the timebase, from its first, no later
 *     than the hardware correlates it, so that the model is never behind;
 *   - report through kgm_chan_resolve the outcome of each command that
 *     names the epoch in progress in the model or the next one, and do so
 *     before pushing a later command for the same channel;
 *   - take a channel's records, and ask for its TIC latches, only once the
 *     hardware has written the matching record, because a late command can
 *     still undo what the model made after its epoch began.
 * A command for an epoch the model has begun takes the channel back to that
 * epoch's boundary, and it waits there for the outcome. The rerun makes
 * again the records taken since, and each must come out as it was taken,
 * or an error is counted: the hardware then reported an outcome that its
 * own records already contradict (an applied STOP after a dump without
 * FINAL, say). The model keeps the last 16 epochs of each channel and 2^18
 * samples of each sub-band for this. The loop engine is modelled by
 * kg_loop_model.c, which a test links when it runs tracking or Tong mode or
 * programs the bandwidth table. */

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define KGC_CHANNELS_MAX 128
#define KGC_RECORD_WORDS 16
#define KGC_CONFIG_WORDS 26

/* Opcodes */
#define KGC_CMD_START        1
#define KGC_CMD_STOP         2
#define KGC_CMD_CODE_RATE    3
#define KGC_CMD_CARRIER_RATE 4
#define KGC_CMD_SLEW         5
#define KGC_CMD_TAP_OFFSETS  6
#define KGC_CMD_LOOP_MODE    7
#define KGC_CMD_BANDWIDTH    8

/* Command statuses */
#define KGC_STATUS_APPLIED      0
#define KGC_STATUS_BAD_CHANNEL  1
#define KGC_STATUS_BAD_FIELD    2
#define KGC_STATUS_OUT_OF_ORDER 3
#define KGC_STATUS_LATE         4
#define KGC_STATUS_STOPPED      5
#define KGC_STATUS_NOT_IDLE     6

/* Stop reasons */
#define KGC_STOP_COMMAND  1
#define KGC_STOP_OVERRUN  2
#define KGC_STOP_TIMEBASE 3
#define KGC_STOP_CONFIG   5

/* Record kinds */
#define KGC_KIND_DUMP      1
#define KGC_KIND_STATUS    2
#define KGC_KIND_STOP      3
#define KGC_KIND_TIC_LATCH 4

/* Dump flags */
#define KGC_FLAG_FIRST   0x01
#define KGC_FLAG_SLEW    0x02
#define KGC_FLAG_RATE    0x04
#define KGC_FLAG_FINAL   0x40

/* ==========================================================================
 * Set-up
 * ========================================================================== */

/* Every channel idle, code memory zero, every queue, record and sample
 * history dropped. The channel count of kgm_chan_channels is kept. */
void kgm_chan_reset(void);

/* NUM_CHANNELS of the build (16 to 128, default 128). */
void kgm_chan_channels(int count);

/* 128-bit code-memory word, w0 = bits [31:0]. A running channel keeps the
 * codes it read at its START. */
void kgm_codemem_write(int word, unsigned w0, unsigned w1, unsigned w2,
                       unsigned w3);

/* Channel configuration word 0 to 25. Reserved bits are dropped. A write
 * to an active channel is ignored, as the hardware answers it with SLVERR. */
void kgm_chan_config(int channel, int word, unsigned value);

/* ==========================================================================
 * Commands
 * ========================================================================== */

/* Pushes a command that the hardware accepted on the bus (a push refused
 * for a full queue is not passed here). Returns 0 when the command is
 * queued, else the entry status, whose record is then queued at once.
 * A START is applied at once: its APPLIED record, or its CONFIG status and
 * channel-stop records, are queued before the call returns. */
int kgm_chan_push(int channel, int opcode, int argument, int tag,
                  unsigned epoch, unsigned payload_low, unsigned payload_high);

/* Outcome reported by the hardware for the oldest command of `channel`
 * with `tag` whose outcome the model has not settled (1 APPLIED, 0 LATE).
 * A channel stops at the first sample of an epoch that an unsettled
 * command names until this call. A report for a command that the model
 * settled itself is compared and counted as an error when it differs. */
void kgm_chan_resolve(int channel, int tag, int applied);

/* Commands accepted and not yet retired, over all channels. */
int kgm_chan_queue_level(void);

/* ==========================================================================
 * Samples
 * ========================================================================== */

/* Next sub-band sample of a band. Indexes follow one another per band. A
 * jump starts a new timebase history and is an error while a channel of
 * the band still needs the samples it skips. */
void kgm_band_sample(int band, unsigned long long index, int i, int q);

/* The same, with the blanker's flag of the sample. */
void kgm_band_sample_blanked(int band, unsigned long long index, int i, int q,
                             int blanked);

/* New timebase: every band's sample history is dropped, so that indexes can
 * start again lower (after an ADC reset). Every channel must have been
 * stopped first, as the hardware stops them all at a restart. */
void kgm_chan_timebase(void);

/* ==========================================================================
 * Records
 * ========================================================================== */

/* Oldest record over all channels, in the order the model made them.
 * Returns 0 when there is none, else the channel number plus one. */
int kgm_record_pop(unsigned *words16);

/* Oldest record of one channel. Returns 1 when one was written. */
int kgm_chan_record_pop(int channel, unsigned *words16);

/* Oldest dump or channel-stop record of one channel, passing over its
 * status records. Returns 1 when one was written. `applied_tag` gets the
 * tag of an APPLIED status still queued ahead of a dump, which the ring
 * should have held first, or -1. Each such status is named once. */
int kgm_chan_take_next(int channel, unsigned *words16, int *applied_tag);

/* Status record of a command, by opcode, tag and epoch, from anywhere among
 * the channel's records. Returns 1 when one was written. `ahead_kind` gets
 * the kind of the first dump or channel-stop record still queued ahead of
 * it (0 for none) and `ahead_epoch` its epoch. */
int kgm_chan_take_status(int channel, int opcode, int tag, unsigned epoch,
                         unsigned *words16, int *ahead_kind, unsigned *ahead_epoch);

/* Double-precision prompt of the channel's last popped dump, from the
 * same samples and replica with cos and sin of the exact 32-bit carrier
 * phase, scaled by 31 as the carrier table is. */
void kgm_chan_prompt_double(int channel, double *i, double *q);

/* ==========================================================================
 * Stops reported by the hardware
 * ========================================================================== */

/* Stop with OVERRUN or TIMEBASE as the hardware reported it, with the
 * index of the channel's next uncorrelated sample from its channel-stop
 * record. Epochs that ended before that sample are dumped, the epoch in
 * progress is not, and the queued commands are retired with STOPPED. When
 * the epoch in progress begins at that sample, its commands whose APPLIED or
 * LATE outcome was reported before the stop keep that outcome. */
void kgm_chan_stop(int channel, int reason, unsigned long long next_index);

/* ==========================================================================
 * TIC
 * ========================================================================== */

/* TIC latch record of `channel` for receiver count `tic_count` (a multiple
 * of 8). Returns 1 when the record was written, 0 when the channel is not
 * pending (idle, or its start sample after the TIC sample), and -1 when
 * the model has not yet reached the TIC sample of the channel. Bits
 * [23:16] (TIC number) are left zero for the caller to fill. */
int kgm_chan_tic(int channel, unsigned long long tic_count, unsigned *words16);

/* Channel state for the time model at TIC count `tic_count`. fields16 gets
 * the band [0], start sample [1..2] and flags [3] (bit 0 active, bit 1
 * started) of the newest START in every case. Returns 0 when the channel never started or starts
 * after the TIC sample; 1 with the state with which it correlates the TIC
 * sample (epoch [4], period [5], chip [6], pilot secondary index [7],
 * fraction [8], carrier phase [9..10], code rate [11], carrier rate [12]);
 * 2 when it stopped at or before the TIC sample, with the stop reason [13]
 * and the next uncorrelated sample [14..15]; and -1 when the model has not
 * yet reached the TIC sample. */
int kgm_chan_tic_state(int channel, unsigned long long tic_count, unsigned *fields16);

/* ==========================================================================
 * Status
 * ========================================================================== */

/* 1 when the channel is active in the model. */
int kgm_chan_active(int channel);

/* Rates of a channel over its samples `first` to `last`, for a read of
 * CH_CODE_RATE and CH_CARRIER_RATE. Bit 0 of the result is set when
 * `code_rate` was the code rate of one of those samples, bit 1 when
 * `carrier_rate` was the carrier rate of one, and bit 2 when the model knows
 * the rates of every sample of the range (it keeps the last 16 epochs, and
 * an epoch whose boundary waits for an outcome is not known yet). */
int kgm_chan_rates_in_use(int channel, unsigned long long first,
                          unsigned long long last, unsigned code_rate,
                          unsigned carrier_rate);

/* Errors seen so far: contract breaches by the caller and outcomes
 * reported by the hardware that contradict the model. Each is also
 * printed on stderr. */
int kgm_chan_errors(void);

#ifdef __cplusplus
}
#endif

#endif
