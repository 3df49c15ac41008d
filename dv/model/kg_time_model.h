/* ==========================================================================
 * kg_time_model.h : measurement and time unit model entry points
 * ========================================================================== */

#ifndef KG_TIME_MODEL_H
#define KG_TIME_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* The model has no clock. Counts are receiver counts. Where the
 * specification leaves a moment open (when a write reaches the ADC side,
 * when the core queues a completion), the caller gives the span of counts
 * in which it can lie, and the model accepts every outcome that the span
 * allows. Where that span decides between two outcomes that the test meant
 * to keep apart, the model counts a set-up error, so a test cannot pass
 * by placing its stimulus where anything goes.
 *
 * The latch fields come from the channel model (kgm_chan_tic_state of
 * kg_channel.c), which a test links when it runs channels. Every mismatch
 * is printed on stderr with the record words. */

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define KGT_RECORD_WORDS 16

#define KGT_KIND_TIC_LATCH 4
#define KGT_KIND_TIC_DONE  5
#define KGT_KIND_EVENT     6
#define KGT_KIND_PPS       7
#define KGT_KIND_TIMEBASE  11

/* PPS registers, as kgt_pps_write takes them */
#define KGT_PPS_CTRL     0
#define KGT_PPS_PERIOD   1
#define KGT_PPS_FRACTION 2
#define KGT_PPS_STEP     3
#define KGT_PPS_WIDTH    4
#define KGT_PPS_START_LO 5
#define KGT_PPS_START_HI 6

/* Outcome of a TIC that is due */
#define KGT_TIC_REFUSED 0
#define KGT_TIC_SET     1
#define KGT_TIC_OPEN    2

/* ==========================================================================
 * Set-up and records
 * ========================================================================== */

/* Everything back to its state after both resets. */
void kgt_reset(int num_channels);

/* One record of the measurement ring, in ring order. Returns the number of
 * mismatches it showed. */
int kgt_record(const unsigned *words16);

/* Retries latch records whose channel the channel model had not yet
 * brought to the TIC sample. */
void kgt_service(void);

/* End of a run: every TIC whose count is below `latest` must be complete,
 * and every record the model still owes is reported. Returns the errors
 * counted over the run. */
int kgt_finish(unsigned long long latest);

/* Errors so far, mismatches and set-up errors together */
int kgt_errors(void);

/* Records taken, by kind (4 to 11) */
int kgt_records(int kind);

/* ==========================================================================
 * TIC
 * ========================================================================== */

/* L (LATEST_COUNT) lies in [low, high] now. An armed TIC that is surely
 * due is set or refused. Returns KGT_TIC_OPEN when a refusal depends on a
 * completion the caller has not seen, which the caller then settles with
 * kgt_tic_outcome from TIC_STATUS. */
int kgt_tic_latest(unsigned long long low, unsigned long long high);

/* TIC_NOW reached the unit while L was in [low, high]. */
int kgt_tic_now(unsigned long long low, unsigned long long high);

/* Outcome of the open TIC, read from TIC_STATUS: 1 set, 0 refused. */
void kgt_tic_outcome(int set);

/* Number the open TIC gets if it is set, and the number of the newest TIC
 * set (0 for none since the core reset). */
int kgt_tic_open_number(void);
int kgt_tic_number(void);

/* A channel against the newest TIC numbered `number`: -1 for no such TIC,
 * else bits [1:0] not pending (0), pending (1) or either (2), bit 2 a latch
 * record taken and bit 3 that record 'not latched'. */
int kgt_tic_channel(int number, int channel);

/* TIC_NEXT written (the _HI write arms) while L was in [low, high]. */
void kgt_tic_arm(unsigned long long next, unsigned long long low,
                 unsigned long long high);

/* TIC_CTRL.PERIODIC and TIC_PERIOD as written */
void kgt_tic_periodic(int on);
void kgt_tic_period(unsigned period);

/* Expected TIC_STATUS fields: ARMED, NUMBER, and PENDING as a span */
void kgt_tic_status(int *armed, int *number, int *pending_low, int *pending_high);

/* Timebase closed (ENABLE cleared or ADC reset asserted): TIC_NOW is
 * refused and armed TICs wait. */
void kgt_tic_close(void);

/* Timebase restart with restart count c0, `restarts` since the core reset.
 * Aborts the TICs still pending and expects the timebase record. */
void kgt_timebase_restart(unsigned long long c0, int restarts);

/* Core reset: TIC state cleared, records on their way lost. */
void kgt_core_reset(void);

/* A channel's START took effect, and a channel-stop record was taken from
 * the dump ring, at ADC count `count`. */
void kgt_channel_start(int channel, unsigned long long count);
void kgt_channel_stop_seen(int channel, unsigned long long count);

/* ==========================================================================
 * Event tags
 * ========================================================================== */

/* EVENT_CTRL.ENABLE written, response at ADC count `count` */
void kgt_event_enable(int on, unsigned long long count);

/* A rising edge that the ADC side sees at a count in [low, high] */
void kgt_event_edge(unsigned long long low, unsigned long long high);

/* ADC reset released, with the input already high or not */
void kgt_event_adc_reset(int high_at_release);

/* Core reset asserted at ADC count `count` */
void kgt_event_core_reset(unsigned long long count);

/* EVENT_STATUS dropped count, read once the ring is drained. Returns 1
 * when it is one the model allows. */
int kgt_event_dropped_check(unsigned value);

/* ==========================================================================
 * PPS
 * ========================================================================== */

/* Register write (KGT_PPS_*), response at ADC count `count` */
void kgt_pps_write(int reg, unsigned value, unsigned long long count);

/* Port values just after the ADC clock edge of count `count`. Counts
 * follow one another from the ADC reset, or from kgt_pps_sync. Returns
 * the mismatches found. */
int kgt_pps_port(unsigned long long count, int out, int valid, unsigned qerr);

/* The next count kgt_pps_port takes */
void kgt_pps_sync(unsigned long long count);

/* ADC reset (the next count is 0), and the core reset around ADC counts */
void kgt_pps_adc_reset(void);
void kgt_pps_core_reset(unsigned long long count);
void kgt_pps_core_release(unsigned long long count);

/* Edges produced since the ADC reset */
int kgt_pps_edges(void);

/* Edges whose last 16 counts were checked on the port */
int kgt_pps_checked(void);

/* Count and error of the next edge, and 1 while armed */
int kgt_pps_next(unsigned long long *count, unsigned *qerr);

/* EVENT_STATUS [31:16], read once the ring is drained */
int kgt_pps_dropped_check(unsigned value);

#ifdef __cplusplus
}
#endif

#endif
