/* ==========================================================================
 * kg_notch_model.h : adaptive notch model entry points
 * ========================================================================== */

#ifndef KG_NOTCH_MODEL_H
#define KG_NOTCH_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* kg_model.c calls kgn_restart and kgn_sample from its mitigation chain
 * when this file is linked. Without it the chain has no notches, which is
 * the same as both notches disabled. */

/* Both notches of every band disabled, SHIFT at its reset value, history
 * dropped */
void kgn_reset(void);

/* MIT_NOTCH of a band as written. It takes effect at the next restart, or
 * at once while the band has taken no sample since the restart, or at the
 * first sample of a later window. */
void kgn_config(int band, unsigned value);

/* Every notch to its start state, with the settings written so far */
void kgn_restart(void);

/* One blanker output sample (14-bit I and Q) in, the notch output out */
void kgn_sample(int band, unsigned long long index, int blanked, int *i, int *q);

/* NOTCH_FREQ words latched at window ends since the restart: their number,
 * and the word of window k (notch 0 in [15:0], notch 1 in [31:16]) */
int kgn_windows(int band);
unsigned kgn_window_frequency(int band, int window);

/* Present frequency word F_j (24 bits) of a notch */
unsigned kgn_frequency(int band, int notch);

#ifdef __cplusplus
}
#endif

#endif
