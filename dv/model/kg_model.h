/* ==========================================================================
 * kg_model.h : reference model entry points over DPI-C
 * ========================================================================== */

#ifndef KG_MODEL_H
#define KG_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* The SystemVerilog side is kg_model_dpi.sv. Argument types follow the
 * DPI-C mapping: longint unsigned is unsigned long long, int unsigned is
 * unsigned, shortint is short, byte is signed char and byte unsigned is
 * unsigned char. Outputs are passed by pointer. */

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define KGM_BANDS   3
#define KGM_BAND_L1 0
#define KGM_BAND_G1 1
#define KGM_BAND_L5 2

#define KGM_CONVERTERS 3
#define KGM_CONV_L1_I  0
#define KGM_CONV_L1_Q  1
#define KGM_CONV_L5    2

#define KGM_PATHS   2
#define KGM_PATH_L1 0
#define KGM_PATH_L5 1

#define KGM_ADC_RATE_HZ 81.84e6

/* ==========================================================================
 * Front end
 * ========================================================================== */

/* Clears every filter and loads the NCO words. c0 is the restart count. */
void kgm_fe_restart(unsigned long long c0, unsigned nco_l1, unsigned nco_g1,
                    unsigned nco_l5);

/* Takes the ADC codes of receiver count `count`. Counts must follow one
 * another from c0. Returns the bands that produced a sample at this count
 * (bit 0 L1, bit 1 G1, bit 2 L5). A count below c0 is ignored. */
int kgm_fe_push(unsigned long long count, unsigned char code_i,
                unsigned char code_q, unsigned char code_l5);

/* The sample of `band` produced by the last push that produced one. */
void kgm_fe_output(int band, unsigned long long *index, short *i, short *q);

/* Number of pushes whose count did not follow the previous one. */
int kgm_fe_errors(void);

/* ==========================================================================
 * Mitigation
 * ========================================================================== */

/* Settings of one band. They act on the next push. The adaptive scale
 * starts from `scale` at the restart, or here if the band has taken no
 * sample since the restart, so the order of config and restart is free. */
void kgm_mit_config(int band, int blank_enable, int blank_threshold,
                    int blank_hold, int scale_adaptive, int scale,
                    int scale_low, int scale_high);

/* Every band back to its restart state. Settings are kept. */
void kgm_mit_restart(void);

/* One 14-bit sub-band sample in, one 4-bit sample out. Returns 1 when the
 * sample closed a window (index mod 1,024 is 1,023). */
int kgm_mit_push(int band, unsigned long long index, short i, short q,
                 signed char *i4, signed char *q4, signed char *blanked);

/* Statistics latched at the last window end of `band`. */
void kgm_mit_window(int band, unsigned *power_in, unsigned *power_out,
                    int *blank_count, int *scale);

/* Windows closed since the restart, and pushes out of index order. */
int kgm_mit_windows(int band);
int kgm_mit_errors(void);

/* ==========================================================================
 * ADC histograms and AGC
 * ========================================================================== */

/* Window of 2^log2 samples, clamped to 10..24. */
void kgm_hist_config(int log2);

/* Drops the window in progress. Windows that began before c0 are not
 * reported. */
void kgm_hist_restart(unsigned long long c0);

/* ADC codes of count `count`. Returns 1 when a reported window ended. */
int kgm_hist_push(unsigned long long count, unsigned char code_i,
                  unsigned char code_q, unsigned char code_l5);

/* Bin of the last reported window, and the windows reported since the
 * restart. */
unsigned kgm_hist_bin(int converter, int code);
int kgm_hist_sequence(void);

/* AGC settings of one path (0 L1, 1 L5): loop or manual word, limits in
 * units of 2^-16 of the samples, and step. */
void kgm_agc_config(int path, int loop, int manual, int low, int high,
                    int step);

/* Loop gain words back to 128. */
void kgm_agc_reset(void);

/* Loop gain word of a path, for a model started on a running loop. */
void kgm_agc_set(int path, int gain);

/* Gain word of a path, as the port will show it. */
int kgm_agc_gain(int path);

/* ==========================================================================
 * Signal synthesis
 * ========================================================================== */

/* Everything here is driven by one seeded generator (xoshiro256**). The
 * same seed and the same sequence of calls give the same ADC codes. Time
 * is the synthesis sample count, starting at 0 and advanced by one each
 * kgm_sig_next and by n each kgm_sig_skip. Levels are ADC levels (an ADC
 * code c stands for 2c - 15) at the nominal gain word 128. */

/* Modulations */
#define KGM_MOD_BPSK  0
#define KGM_MOD_BOC11 1
#define KGM_MOD_CBOC  2

/* Components of a satellite */
#define KGM_COMP_DATA  0
#define KGM_COMP_PILOT 1

/* Jammer kinds */
#define KGM_JAM_CW           0
#define KGM_JAM_PULSED_CW    1
#define KGM_JAM_PULSED_NOISE 2

#define KGM_SATS_MAX      64
#define KGM_JAMMERS_MAX   8
#define KGM_CODE_MAX      16383
#define KGM_SECONDARY_MAX 128

/* Drops every satellite and jammer, seeds the generator, time to 0, noise
 * sigma 3.0 levels on both paths, gain word 128 on both paths and a gain
 * law of 0.25 dB per step. */
void kgm_sig_init(unsigned long long seed);

/* Noise standard deviation per real component, in levels at gain 128. */
void kgm_sig_noise(int path, double sigma);

/* Gain word applied as an input scale of
 * 10^((word - 128) * db_per_step / 20). */
void kgm_sig_gain(int path, int word);
void kgm_sig_gain_law(double db_per_step);

/* Adds a satellite and returns its number, or -1 when full.
 *   path        0 complex L1/E1/G1, 1 real L5/E5a
 *   if_hz       band centre at the ADC
 *   doppler_hz  Doppler at time 0, so the carrier is if_hz + doppler_hz
 *   rate_hz_s   Doppler rate
 *   rf_hz       radio frequency, which scales the Doppler onto the code
 *   chip_hz     nominal chip rate
 *   delay_chips code phase at time 0, in chips of the primary code
 *   cn0_dbhz    carrier to noise density against the noise of the path
 *   modulation  KGM_MOD_*
 * The data component gets a random memory code of 1,023 chips, 20 code
 * periods per bit and random bits. The pilot is off until it gets a code.
 * With a pilot, BPSK and BOC(1,1) put the data on I and the pilot on Q,
 * and CBOC puts both on I as data minus pilot, each at half the power. */
int kgm_sig_add_sat(int path, double if_hz, double doppler_hz,
                    double rate_hz_s, double rf_hz, double chip_hz,
                    double delay_chips, double cn0_dbhz, int modulation);

/* Random memory code of `length` chips for a component. */
void kgm_sig_sat_memory_code(int sat, int component, int length);

/* LFSR pair code of `length` chips from two 14-bit registers. Chip j is
 * parity(r1 & output1) xor parity(r2 & output2), and each register then
 * steps to {r[12:0], parity(r & feedback)}. Chip 0 comes from the initial
 * states, and both registers reload them after chip length - 1. Masks and
 * states are cut to bits [stages-1:0]. A zero mask or state is replaced by
 * a random one (a random feedback has bit stages-1 set). */
void kgm_sig_sat_lfsr(int sat, int component, int stages, unsigned feedback1,
                      unsigned output1, unsigned init1, unsigned feedback2,
                      unsigned output2, unsigned init2, int length);

/* The LFSR settings in use after random replacement. */
void kgm_sig_sat_lfsr_get(int sat, int component, unsigned *feedback1,
                          unsigned *output1, unsigned *init1, unsigned *feedback2,
                          unsigned *output2, unsigned *init2);

/* Secondary code of `length` chips (0 for none), chip k in bit k of
 * bits_low (k < 64) or bits_high. A secondary chip of 1 inverts a whole
 * primary period. */
void kgm_sig_sat_secondary(int sat, int component, int length,
                           unsigned long long bits_low,
                           unsigned long long bits_high);

/* Primary code periods per data bit (0 for no data bits). Bits are random. */
void kgm_sig_sat_data(int sat, int periods_per_bit);

/* Chip k (0 or 1) of a component's primary code, and its length. */
int kgm_sig_sat_chip(int sat, int component, int k);
int kgm_sig_sat_length(int sat, int component);

/* Data bit k (0 or 1). Bit k spans primary periods
 * k * periods_per_bit to (k + 1) * periods_per_bit - 1. A bit of 1
 * inverts the data component. */
int kgm_sig_sat_bit(int sat, long long k);

/* Code phase in chips (unwrapped, from period 0) and carrier phase in
 * cycles (without the random start phase) at sample time n. */
double kgm_sig_sat_code_phase(int sat, unsigned long long n);
double kgm_sig_sat_carrier_phase(int sat, unsigned long long n);

/* Adds a jammer and returns its number, or -1 when full. Amplitude is the
 * peak (CW) or sigma (noise) in levels. A pulse starts at every multiple
 * of period_samples plus offset_samples and lasts width_samples. CW
 * jammers ignore the pulse fields. */
int kgm_sig_add_jammer(int path, int kind, double freq_hz, double amplitude,
                       int period_samples, int width_samples,
                       int offset_samples);

/* Sweep of a CW or pulsed CW jammer: its frequency moves by rate_hz_s in
 * each second from time 0. */
void kgm_sig_jammer_sweep(int jammer, double rate_hz_s);

/* Next ADC sample of both paths, as offset-binary codes. */
void kgm_sig_next(unsigned char *code_i, unsigned char *code_q,
                  unsigned char *code_l5);

/* Advances time by n samples without output, as while the ADC clock is
 * stopped. */
void kgm_sig_skip(unsigned long long n);

/* Time in samples of the next kgm_sig_next. */
unsigned long long kgm_sig_time(void);

/* Uniform 32-bit word from the synthesis generator, for seeded choices. */
unsigned kgm_sig_random(void);

#ifdef __cplusplus
}
#endif

#endif
