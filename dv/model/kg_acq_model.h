/* ==========================================================================
 * kg_acq_model.h : acquisition engine model entry points over DPI-C
 * ========================================================================== */

#ifndef KG_ACQ_MODEL_H
#define KG_ACQ_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* The SystemVerilog side is kg_acq_dpi.sv, with the DPI-C argument mapping
 * of kg_model.h. A record is sixteen 32-bit words, word 0 holding bits
 * [31:0] of the 64-byte record.
 *
 * The model has no clock. Register writes are mirrored into it as the
 * hardware accepted them, and a job runs when its START is written. Where
 * the outcome depends on timing (which ring block a capture starts with,
 * which ADC sample a raw capture starts with, where an abort or a restart
 * cuts a job), the caller passes the outcome the hardware reported to
 * kgm_acq_finish, which checks that it is a possible one and then forms the
 * records the job must have written. */

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define KGA_RECORD_WORDS  16
#define KGA_CODE_WORDS    8
#define KGA_DOPPLER_LIST  64
#define KGA_SLOTS         16
#define KGA_POINTS_MAX    16384
#define KGA_SNAPSHOT_MAX  (4 * KGA_POINTS_MAX)

/* Jobs */
#define KGA_JOB_CAPTURE      0
#define KGA_JOB_SEARCH       1
#define KGA_JOB_SPECTRUM     2
#define KGA_JOB_SNAPSHOT_OUT 3
#define KGA_JOB_SNAPSHOT_IN  4

/* Job statuses */
#define KGA_STATUS_DONE         0
#define KGA_STATUS_TIMEBASE     1
#define KGA_STATUS_ABORTED      2
#define KGA_STATUS_SATURATED    3
#define KGA_STATUS_SLOT_REFUSED 4
#define KGA_STATUS_OVERRUN      5
#define KGA_STATUS_BAD_SETTING  6
#define KGA_STATUS_LOAD_ERROR   7

/* Record kinds */
#define KGA_KIND_BIN     8
#define KGA_KIND_SUMMARY 9
#define KGA_KIND_JOB     12

/* Register addresses that the model mirrors */
#define KGA_REG_CTRL          0x0700u
#define KGA_REG_SIZE          0x0708u
#define KGA_REG_MIXER         0x070Cu
#define KGA_REG_DECIM         0x0710u
#define KGA_REG_LENGTH        0x0714u
#define KGA_REG_CACHE         0x0718u
#define KGA_REG_WINDOW        0x071Cu
#define KGA_REG_ADDR_LO       0x0720u
#define KGA_REG_ADDR_HI       0x0724u
#define KGA_REG_DOPPLER_INDEX 0x0740u
#define KGA_REG_DOPPLER_DATA  0x0744u
#define KGA_REG_CODE          0x0760u

/* ==========================================================================
 * Set-up
 * ========================================================================== */

/* Core reset of a build with FFT_MAX_POINTS `points` (4,096 to 16,384):
 * registers to their reset values, job number 0, first count 0, every cache
 * slot invalid, records dropped. Sample histories and code memory are kept,
 * and so is the snapshot, whose contents the hardware leaves undefined. */
void kgm_acq_reset(int points);

/* 128-bit code-memory word, w0 = bits [31:0]. */
void kgm_acq_codemem_write(int word, unsigned w0, unsigned w1, unsigned w2,
                           unsigned w3);

/* Register write the hardware took with OKAY. Returns 1 when it started a
 * job. Writes the hardware ignores (settings while busy, START while busy,
 * ABORT) change nothing here. */
int kgm_acq_write(unsigned address, unsigned value);

/* Register read, for the index step of DOPPLER_DATA. Returns the value the
 * register should read, or 0 for registers the model does not hold. */
unsigned kgm_acq_read(unsigned address);

/* ==========================================================================
 * Inputs of a capture and a load
 * ========================================================================== */

/* Sub-band sample of the ring of `band`, 4-bit two's complement levels.
 * The model keeps the last 2^20 samples of each band. */
void kgm_acq_band_sample(int band, unsigned long long index, int i, int q);

/* ADC codes of receiver count `count`. The model keeps the last 2^20. */
void kgm_acq_raw_sample(unsigned long long count, int code_i, int code_q,
                        int code_l5);

/* Memory beat `beat` of the running snapshot-from-memory job, w0 = bits
 * [31:0]. */
void kgm_acq_load_beat(int beat, unsigned w0, unsigned w1, unsigned w2,
                       unsigned w3);

/* Direct snapshot load (LOAD_CTRL target 1), one 16-sample beat at
 * snapshot word `beat` (16 samples each). The first count is unchanged. */
void kgm_acq_snapshot_beat(int beat, unsigned w0, unsigned w1, unsigned w2,
                           unsigned w3);

/* ==========================================================================
 * Jobs
 * ========================================================================== */

/* Ends the running job with the outcome the hardware reported and queues
 * the records it must have written. `status` is the status of its final
 * record. `first` is the first count of a capture's record (receiver count
 * of input sample 0). `count` is the samples field of a job record, or for
 * a search the number of bin records written before an abort or restart.
 * Returns 0, or -1 with a message on stderr when the outcome is not one the
 * specification allows (it is counted in kgm_acq_errors). A job that failed
 * its settings check, a search or a build that ran to its end, and a
 * transfer that ran to its end are settled by the model alone, and the
 * arguments are then only compared. */
int kgm_acq_finish(int status, unsigned long long first, unsigned count);

/* 1 while a job has started and not been finished. */
int kgm_acq_busy(void);

/* Job code, own status and job number of the running or last job. */
int kgm_acq_job(void);
int kgm_acq_status(void);
int kgm_acq_job_number(void);

/* Number of snapshot samples of a ring capture that are complete before
 * the first sample of its block `block` (counted from its first block). */
unsigned kgm_acq_overrun_count(unsigned block);

/* Oldest queued record of the acquisition ring. Returns 1 when one was
 * written. */
int kgm_acq_record_pop(unsigned *words16);

/* Snapshot sample, first count, and the state of a cache slot. */
int kgm_acq_snapshot(int index);
unsigned long long kgm_acq_first(void);
int kgm_acq_slot(int slot, int *size, int *exponent);

/* Result of the last search bin by bin: peak, second peak, floor,
 * exponent and code phase of bin `bin`, and its saturation mark. */
void kgm_acq_bin_result(int bin, unsigned *peak, unsigned *second,
                        unsigned *floor_value, int *exponent, int *phase,
                        int *saturated);

/* Errors counted so far. */
int kgm_acq_errors(void);

/* ==========================================================================
 * Transform access for the model checks
 * ========================================================================== */

/* Clears the history of the transform (0 forward, 1 inverse). */
void kgm_acq_fft_clear(int inverse);

/* One frame of 2^log2 points through the transform. Points are taken and
 * given in natural order (x(n), and X(k) for the forward transform, Y(k)
 * and y(n) for the inverse one), I and Q in separate arrays. Returns the
 * output exponent and sets *saturated. shifts gets the shift of every
 * scaling stage (up to 8). */
int kgm_acq_fft(int inverse, int log2, int train, int exponent,
                const int *in_i, const int *in_q, int *out_i, int *out_q,
                int *saturated, int *shifts);

/* Error bounds of the frame last sent through the transform, in output
 * least significant bits, for an exact output of root mean square `sigma`
 * (also in output bits). */
void kgm_acq_fft_bounds(int inverse, double sigma, double *bound_rms,
                        double *bound_max);

#ifdef __cplusplus
}
#endif

#endif
