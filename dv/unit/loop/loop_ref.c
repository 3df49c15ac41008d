/* ============================================================================
 * loop_ref.c : loop engine reference, written from the interface spec
 * ============================================================================ */

#include <math.h>
#include <stdint.h>
#include <string.h>

#define CHANNELS      128
#define ENTRIES       16
#define WORDS         8
#define RECORD_WORDS  16
#define WINDOW        32

enum { MODE_OPEN, MODE_TRACKING, MODE_TONG, MODE_BYPASS };
enum { KIND_DUMP = 1, KIND_COMMAND = 2, KIND_STOP = 3 };
enum { OP_START = 1, OP_CODE_RATE = 3, OP_CARRIER_RATE = 4, OP_TAPS = 6, OP_BANDWIDTH = 8 };
enum { TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL };
enum { K1, K2, K3, F1, F2, D1, D2, THRESHOLDS };

static const int32_t ALPHA[16] = {2097152, 1238021, 654136, 332050, 166669, 83416,
                                  41718,   20860,   10430,  5215,   2608,   1304,
                                  652,     326,     163,    81};

typedef struct {
  /* configuration at the START */
  int data_enable, bandwidth;
  int32_t ve_cfg, vl_cfg;
  uint32_t start_code, start_carrier, aiding, tong, tong_threshold, bump;

  /* loop state */
  int64_t v, a, c;
  int p, p_valid;
  int m;
  int mode_valid, last_mode;
  int k, detected, be, bl;
  uint32_t h;
  int h_valid;
  int32_t d_ve, d_vl;
  int b;
  int wc, g;
  uint64_t s2, s4;
  int cn0, phase_lock, cn0_lock;
} channel_t;

static channel_t channel[CHANNELS];
static channel_t pending_cfg[CHANNELS];
static uint32_t table[ENTRIES][WORDS];

/* ==========================================================================
 * Integer helpers
 * ========================================================================== */

static int64_t floor_shift(int64_t value, int shift) {
  /* arithmetic shift, rounding toward minus infinity */
  return value >> shift;
}

static int64_t wrap(int64_t value, int bits) {
  uint64_t mask = (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t u = (uint64_t)value & mask;
  if (bits < 64 && (u >> (bits - 1)) & 1) u |= ~mask;
  return (int64_t)u;
}

static int bitlen(uint64_t value) {
  int n = 0;
  while (value) {
    n++;
    value >>= 1;
  }
  return n;
}

static int64_t clamp(int64_t value, int64_t lo, int64_t hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}

/* sat_48: the 48-bit two's complement range */
static int64_t sat48(int64_t value) {
  return clamp(value, -((int64_t)1 << 47), ((int64_t)1 << 47) - 1);
}

/* ==========================================================================
 * CORDIC (section 6.3)
 * ========================================================================== */

void lref_vector(long long x_in, long long y_in, int *phase, long long *magnitude) {
  int64_t X = x_in, Y = y_in, x0, y0, z, x, y;
  int s;
  if (X == 0 && Y == 0) {
    *phase = 0;
    *magnitude = 0;
    return;
  }
  if (X < 0) {
    x0 = -X;
    y0 = -Y;
    z = 1 << 23;
  } else {
    x0 = X;
    y0 = Y;
    z = 0;
  }
  {
    uint64_t A = (uint64_t)(x0 > (y0 < 0 ? -y0 : y0) ? x0 : (y0 < 0 ? -y0 : y0));
    s = 32 - bitlen(A);
  }
  x = x0 * ((int64_t)1 << s);
  y = y0 * ((int64_t)1 << s);
  for (int i = 0; i < 16; i++) {
    int64_t xn, yn;
    if (y >= 0) {
      xn = x + floor_shift(y, i);
      yn = y - floor_shift(x, i);
      z = z + ALPHA[i];
    } else {
      xn = x - floor_shift(y, i);
      yn = y + floor_shift(x, i);
      z = z - ALPHA[i];
    }
    x = xn;
    y = yn;
    z = wrap(z, 24);
  }
  *phase = (int)wrap(floor_shift(z + 128, 8), 16);
  *magnitude = (s > 0) ? floor_shift(x + ((int64_t)1 << (s - 1)), s) : x;
}

int lref_divide(long long y_in, long long x_in) {
  int64_t y = y_in, x = x_in, z = 0;
  int n;
  if (x == 0) return 0;
  n = bitlen((uint64_t)x) - 32;
  if (n > 0) {
    x = floor_shift(x, n);
    y = floor_shift(y, n);
  } else {
    x = x * ((int64_t)1 << -n);
    y = y * ((int64_t)1 << -n);
  }
  for (int i = 0; i < 16; i++) {
    if (y >= 0) {
      y = y - floor_shift(x, i);
      z = z + (1 << (15 - i));
    } else {
      y = y + floor_shift(x, i);
      z = z - (1 << (15 - i));
    }
  }
  return (int)clamp(z, -32767, 32767);
}

/* ==========================================================================
 * Filters (section 6.5) and C/N0 (section 6.6)
 * ========================================================================== */

static int64_t term(uint32_t word, int x) {
  int64_t mu = word & 0xFFFF;
  int sigma = (word >> 16) & 31;
  int64_t rho = sigma > 0 ? ((int64_t)1 << (sigma - 1)) : 0;
  return floor_shift(mu * x + rho, sigma);
}

static int64_t aid(uint32_t aiding, int32_t rate) {
  /* floor(CH_AIDING * r / 2^16), exact in 128 bits */
  __int128 product = (__int128)(uint64_t)aiding * (__int128)rate;
  return (int64_t)(product >> 16);
}

static int log256(uint64_t value) {
  int t = bitlen(value) - 1;
  int f = (int)(((t >= 6) ? (value >> (t - 6)) : (value << (6 - t))) & 63);
  return 256 * t + (int)lround(256.0 * log2(1.0 + f / 64.0));
}

static uint64_t isqrt(uint64_t value) {
  uint64_t r = (uint64_t)sqrtl((long double)value);
  while (r * r > value) r--;
  while ((r + 1) * (r + 1) <= value) r++;
  return r;
}

static const int BAND_LOG[4] = {6217, 5961, 6473, 6217};

static void close_window(channel_t *ch, int band, uint32_t samples) {
  __int128 dm = 2 * (__int128)ch->s2 * (__int128)ch->s2 - 32 * (__int128)ch->s4;
  uint32_t thresholds = table[ch->b][THRESHOLDS];
  int estimate;
  if (dm <= 0) {
    estimate = 0;
  } else {
    uint64_t r = isqrt((uint64_t)dm);
    int64_t n = (int64_t)ch->s2 - (int64_t)r;
    if (n == 0) {
      estimate = 255;
    } else {
      int64_t C = log256(r) - log256((uint64_t)n) + BAND_LOG[band] - log256(samples);
      estimate = (int)clamp(floor_shift(771 * C + 32768, 16), 0, 255);
    }
  }
  ch->cn0 = estimate;
  ch->cn0_lock = estimate >= (int)(thresholds >> 24);
  if (estimate < (int)(thresholds & 0xFF))
    ch->b = (thresholds >> 16) & 15;
  else if (estimate > (int)((thresholds >> 8) & 0xFF))
    ch->b = (thresholds >> 20) & 15;
  ch->wc = 0;
  ch->s2 = 0;
  ch->s4 = 0;
}

/* ==========================================================================
 * Interface to the testbench
 * ========================================================================== */

void lref_reset(void) {
  memset(channel, 0, sizeof channel);
  memset(pending_cfg, 0, sizeof pending_cfg);
  memset(table, 0, sizeof table);
}

void lref_config(int ch, int data_enable, int bandwidth, int ve, int vl, int start_code,
                 int start_carrier, int aiding, int tong, int tong_threshold, int bump) {
  channel_t *c = &pending_cfg[ch];
  c->data_enable = data_enable & 1;
  c->bandwidth = bandwidth & 15;
  c->ve_cfg = (int16_t)ve;
  c->vl_cfg = (int16_t)vl;
  c->start_code = (uint32_t)start_code;
  c->start_carrier = (uint32_t)start_carrier;
  c->aiding = (uint32_t)aiding;
  c->tong = (uint32_t)tong;
  c->tong_threshold = (uint32_t)tong_threshold;
  c->bump = (uint32_t)bump & 0xFF;
}

void lref_table(int entry, int word, int value) { table[entry & 15][word & 7] = (uint32_t)value; }

/* Status bits: [7:0] C/N0, [8] phase lock, [9] C/N0 lock, [13:10] entry */
int lref_status(int ch) {
  channel_t *c = &channel[ch];
  return (c->cn0 & 0xFF) | (c->phase_lock << 8) | (c->cn0_lock << 9) | ((c->b & 15) << 10);
}

/* out: [0] PHASE_LOCK flag, [1] stage write, [2] update valid, [3] epoch,
 * [4] carrier valid, [5] carrier rate, [6] code valid, [7] code rate,
 * [8] slew valid, [9] slew, [10] mode valid, [11] mode */
void lref_record(const int *words, int mode, int *out) {
  uint32_t w[RECORD_WORDS];
  int kind, chn, band;
  channel_t *ch;
  memset(out, 0, 12 * sizeof(int));
  for (int i = 0; i < RECORD_WORDS; i++) w[i] = (uint32_t)words[i];
  kind = w[0] & 15;
  band = (w[0] >> 4) & 3;
  chn = (w[0] >> 6) & 127;
  ch = &channel[chn];

  if (kind == KIND_COMMAND) {
    int status = (w[0] >> 16) & 0xFF, opcode = (w[0] >> 24) & 15;
    uint32_t low = w[3], high = w[4];
    if (status != 0) return;
    switch (opcode) {
      case OP_START: {
        channel_t *cfg = &pending_cfg[chn];
        *ch = *cfg;
        ch->v = (int64_t)(int32_t)cfg->start_carrier * 65536;
        ch->a = 0;
        ch->c = sat48((int64_t)cfg->start_code * 65536 - aid(cfg->aiding, (int32_t)cfg->start_carrier));
        ch->p_valid = 0;
        ch->m = 16384;
        ch->k = cfg->tong & 0xFF;
        ch->detected = 0;
        ch->be = ch->bl = 0;
        ch->h_valid = 0;
        ch->d_ve = cfg->ve_cfg;
        ch->d_vl = cfg->vl_cfg;
        ch->b = cfg->bandwidth;
        ch->wc = ch->g = 0;
        ch->s2 = ch->s4 = 0;
        ch->cn0 = ch->phase_lock = ch->cn0_lock = 0;
        ch->mode_valid = 0;
        break;
      }
      case OP_CARRIER_RATE:
        ch->v = (int64_t)(int32_t)low * 65536;
        ch->a = 0;
        break;
      case OP_CODE_RATE:
        ch->c = sat48((int64_t)low * 65536 - aid(ch->aiding, (int32_t)floor_shift(ch->v, 16)));
        break;
      case OP_TAPS:
        ch->d_ve = (int16_t)(low & 0xFFFF);
        ch->d_vl = (int16_t)(high >> 16);
        break;
      case OP_BANDWIDTH:
        ch->b = low & 15;
        break;
      default:
        break;
    }
    return;
  }
  if (kind == KIND_STOP) {
    ch->phase_lock = 0;
    ch->cn0_lock = 0;
    return;
  }
  if (kind != KIND_DUMP) return;

  {
    uint32_t epoch = w[1];
    uint32_t samples = w[2] & 0xFFFFFF;
    int32_t tap_i[5], tap_q[5];
    int phase[5];
    long long mag[5];
    int entry = ch->b; /* everything a dump computes uses the entry held before it */
    uint32_t *coef = table[entry];
    int phi4, phi, f, D;
    int entering = !ch->mode_valid || ch->last_mode != mode;
    int counted = !ch->h_valid || (int32_t)(epoch - ch->h) >= 0;
    int32_t rc = 0;
    uint32_t rk = 0;
    int slew_valid = 0, switch_tracking = 0;
    int32_t slew = 0;

    for (int t = 0; t < 5; t++) {
      tap_i[t] = (int32_t)w[4 + 2 * t];
      tap_q[t] = (int32_t)w[5 + 2 * t];
      lref_vector(tap_i[t], tap_q[t], &phase[t], &mag[t]);
    }
    phi4 = phase[TAP_P];
    phi = ch->data_enable ? phi4 : (int)wrap(phi4, 15);
    if (!ch->p_valid)
      f = 0;
    else
      f = ch->data_enable ? (int)wrap(phi4 - ch->p, 16) : (int)wrap(phi4 - ch->p, 15);
    D = lref_divide(mag[TAP_E] - mag[TAP_L], mag[TAP_E] + mag[TAP_L]);

    /* entering a mode */
    if (entering && mode == MODE_TRACKING) {
      ch->a = 0;
      ch->be = ch->bl = 0;
    }
    if (entering && mode == MODE_TONG) {
      ch->k = ch->tong & 0xFF;
      ch->detected = 0;
    }

    if (mode == MODE_TRACKING) {
      int64_t o, u;
      ch->a = sat48(ch->a + term(coef[K3], phi) + term(coef[F2], f));
      ch->v = sat48(ch->v + ch->a + term(coef[K2], phi) + term(coef[F1], f));
      o = ch->v + term(coef[K1], phi);
      rc = (int32_t)clamp(floor_shift(o + 32768, 16), INT32_MIN, INT32_MAX);
      ch->c = sat48(ch->c - term(coef[D2], D));
      u = ch->c - term(coef[D1], D) + aid(ch->aiding, rc);
      rk = (uint32_t)clamp(floor_shift(u + 32768, 16), 0, band == 1 ? 0x40000000ll : 0x80000000ll);

      /* bump-jump */
      if (ch->bump != 0 && counted) {
        ch->be = mag[TAP_VE] > mag[TAP_P] ? (ch->be < 255 ? ch->be + 1 : 255) : (ch->be > 0 ? ch->be - 1 : 0);
        ch->bl = mag[TAP_VL] > mag[TAP_P] ? (ch->bl < 255 ? ch->bl + 1 : 255) : (ch->bl > 0 ? ch->bl - 1 : 0);
        if (ch->be >= (int)ch->bump || ch->bl >= (int)ch->bump) {
          slew_valid = 1;
          slew = (ch->be >= (int)ch->bump) ? ch->d_ve : ch->d_vl;
          ch->be = ch->bl = 0;
          ch->h = epoch + 2;
          ch->h_valid = 1;
        }
      }
    }

    if (mode == MODE_TONG && !ch->detected && counted) {
      if ((uint64_t)mag[TAP_P] > ch->tong_threshold)
        ch->k = ch->k < 255 ? ch->k + 1 : 255;
      else if (ch->k > 0)
        ch->k--;
      if (ch->k >= (int)((ch->tong >> 8) & 0xFF)) {
        ch->detected = 1;
        switch_tracking = 1;
      } else if (ch->k == 0) {
        slew_valid = 1;
        slew = (int16_t)(ch->tong >> 16);
        ch->k = ch->tong & 0xFF;
        ch->h = epoch + 2;
        ch->h_valid = 1;
      }
    }

    /* phase lock */
    {
      int mag_phi = phi < 0 ? -phi : phi;
      ch->m = ch->m + (int)floor_shift(mag_phi - ch->m, 4);
      ch->phase_lock = ch->m < 64 * (int)(coef[K1] >> 24);
    }

    /* C/N0 window */
    {
      uint64_t q;
      if (ch->wc == 0) {
        int len = bitlen((uint64_t)mag[TAP_P]);
        ch->g = len > 8 ? len - 8 : 0;
      }
      q = (uint64_t)mag[TAP_P] + (ch->g > 0 ? (1ull << (ch->g - 1)) : 0);
      q >>= ch->g;
      if (q > 4095) q = 4095;
      ch->s2 += q * q;
      ch->s4 += q * q * q * q;
      ch->wc++;
      if (ch->wc == WINDOW) close_window(ch, band, samples);
    }

    ch->p = phi4;
    ch->p_valid = 1;
    ch->mode_valid = 1;
    ch->last_mode = mode;

    out[0] = ch->phase_lock;
    out[1] = (mode == MODE_TRACKING || mode == MODE_TONG);
    if (mode == MODE_TRACKING || slew_valid || switch_tracking) {
      out[2] = 1;
      out[3] = (int)(epoch + 2);
    }
    if (mode == MODE_TRACKING) {
      out[4] = 1;
      out[5] = rc;
      out[6] = 1;
      out[7] = (int)rk;
    }
    if (slew_valid) {
      out[8] = 1;
      out[9] = slew;
    }
    if (switch_tracking) {
      out[10] = 1;
      out[11] = MODE_TRACKING;
    }
  }
}
