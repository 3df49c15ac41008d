/* ==========================================================================
 * kg_loop_model.h : loop engine reference model entry points
 * ========================================================================== */

#ifndef KG_LOOP_MODEL_H
#define KG_LOOP_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* The model runs in two places. The channel model keeps one kgl_state_t per
 * channel inside the state it rolls back, feeds it every record it makes
 * through kgl_record and takes the loop's fields at each epoch boundary
 * through kgl_boundary. The stream entry points keep a state per channel of
 * their own and take the records as they come off the dump ring, so that a
 * scoreboard can check the ring alone. The SystemVerilog imports are in
 * dv/top/top_loop_dpi.svh. */

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define KGL_CHANNELS_MAX    128
#define KGL_RECORD_WORDS    16
#define KGL_BW_ENTRIES      16
#define KGL_BW_WORDS        8
#define KGL_PENDING         4

#define KGL_MODE_OPEN       0
#define KGL_MODE_TRACKING   1
#define KGL_MODE_TONG       2
#define KGL_MODE_BYPASS     3

#define KGL_FLAG_LOOP       0x10u
#define KGL_FLAG_PHASE_LOCK 0x20u

/* Loop fields of CH_STATE, in place */
#define KGL_STATE_MASK      0x3FFF0000u

/* ==========================================================================
 * Channel state
 * ========================================================================== */

typedef struct {
    int      valid;
    uint32_t epoch;
    int      rates;
    int32_t  carrier_rate;
    uint32_t code_rate;
    int      slew_valid;
    int32_t  slew;
    int      to_tracking;
} kgl_update_t;

typedef struct {
    int          set_up;
    int          channel;
    int          band;

    /* Configuration at the START */
    int          data_enable;
    uint32_t     aiding;
    uint32_t     tong;
    uint32_t     tong_threshold;
    unsigned     bump_limit;

    /* Mode of the newest epoch, LOOP_MODE command of the coming epoch */
    int          mode;
    uint32_t     mode_epoch;
    int          command_mode_valid;
    uint32_t     command_mode_epoch;
    int          command_mode;
    int          dump_seen;
    int          dump_mode;

    /* Loop state of the specification */
    int64_t      v;
    int64_t      a;
    int64_t      c;
    int          p;
    int          p_valid;
    unsigned     m;
    unsigned     k;
    int          detected;
    unsigned     be;
    unsigned     bl;
    uint32_t     h;
    int          h_valid;
    int          d_ve;
    int          d_vl;
    unsigned     b;
    unsigned     wc;
    unsigned     g;
    uint64_t     s2;
    uint64_t     s4;
    unsigned     cn0;
    int          phase_lock;
    int          cn0_lock;

    /* Epochs of the newest applied CARRIER_RATE and CODE_RATE commands */
    int          carrier_command_valid;
    uint32_t     carrier_command_epoch;
    int          code_command_valid;
    uint32_t     code_command_epoch;

    kgl_update_t pending[KGL_PENDING];

    /* Double-precision path */
    double       dv;
    double       da;
    double       dc;
    double       dp;
    int          dp_valid;
    double       dm2;
    double       dm4;
} kgl_state_t;

/* ==========================================================================
 * Set-up and bandwidth table
 * ========================================================================== */

/* Bandwidth table to zero, stream states, history and figures dropped */
void kgl_reset(void);

void kgl_bw_write(int entry, int word, unsigned value);
unsigned kgl_bw_read(int entry, int word);

/* ==========================================================================
 * CORDIC
 * ========================================================================== */

/* Phase in 2^-16 cycle, magnitude with the CORDIC gain */
int kgl_cordic_vector(int x, int y, long long *magnitude);

/* Quotient y / x in 2^-15, for |y| <= x */
int kgl_cordic_linear(long long y, long long x);

/* ==========================================================================
 * Channel model hooks
 * ========================================================================== */

/* One record of the channel in stream order, including dumps that are not
 * written because DUMP_ENABLE is clear. `config` holds the channel's 26
 * configuration words, read at a START. `argument` is the command's
 * argument for a status record (the mode of LOOP_MODE), else 0. Sets or
 * clears PHASE_LOCK in a dump. */
void kgl_record(kgl_state_t *state, const uint32_t *config, uint32_t *words,
                unsigned argument);

/* Loop fields for the epoch starting now, merged under the commands of the
 * epoch that have already applied (each have flag set). Call after the
 * status records of the epoch's commands. Returns KGL_FLAG_LOOP when a loop
 * rate was taken. */
unsigned kgl_boundary(kgl_state_t *state, uint32_t epoch, int *have_code_rate,
                      uint32_t *code_rate, int *have_carrier_rate,
                      uint32_t *carrier_rate, int *have_slew, uint32_t *slew);

/* ==========================================================================
 * Stream model
 * ========================================================================== */

/* Configuration word of a channel, taken at its next START record */
void kgl_stream_config(int channel, int word, unsigned value);

/* Argument of a pushed command, found again by its tag when its status
 * record arrives, because a status record does not carry it */
void kgl_stream_command(int channel, int opcode, int argument, int tag);

/* Next ring record. Returns the PHASE_LOCK flag the dump must carry, or -1
 * for another kind. */
int kgl_stream_record(const unsigned *words16);

/* CH_STATE loop fields after the last record of the channel */
unsigned kgl_stream_state(int channel);

/* ==========================================================================
 * Figures of the channel model's dumps
 * ========================================================================== */

/* CH_STATE loop fields after the dump of `epoch`. Returns 0 when the model
 * has no dump of that epoch among the channel's last 256. */
int kgl_state_after(int channel, unsigned epoch, unsigned *state);

/* Discriminators and update of the dump of `epoch`. Returns 0 when unknown. */
int kgl_dump_figures(int channel, unsigned epoch, int *mode, int *phase, int *dll,
                     long long *prompt, int *rates, int *carrier_rate,
                     unsigned *code_rate, int *slew_valid, int *slew);

/* Last closed C/N0 window of the channel: estimate, and the same moments
 * from unrounded magnitudes in double precision (dB-Hz). Returns 0 before
 * the first window closes. */
int kgl_cn0_figures(int channel, int *estimate, double *estimate_double);

/* Worst prompt phase error against double atan2 over every dump, in
 * cycles, and the largest difference of the loop rates from the same
 * filters in double precision, in Hz */
double kgl_phase_error_worst(void);
void kgl_rate_error_worst(double *carrier_hz, double *code_hz);

/* Loop updates whose carrier rate was clamped, and whose code rate was
 * clamped to the sub-band's largest or to 0 */
void kgl_clamp_counts(int *carrier, int *code_high, int *code_low);

/* Loop updates in which a, v or c was held at its 48-bit limit */
void kgl_saturation_counts(int *a, int *v, int *c);

/* Loop updates with c at its upper limit, and those of them whose code
 * rate would differ if the carries out of the low 26 bits of the code sum
 * (c, -T(D1, D), A(Rc) and the rounding term, each split at bit 26) were
 * dropped */
void kgl_code_carry_counts(int *at_limit, int *carries);

#ifdef __cplusplus
}
#endif

#endif
