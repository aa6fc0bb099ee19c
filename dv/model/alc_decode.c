/* ============================================================================
 * alc_decode.c : windowed max-log-MAP decoder and re-encoder
 * ============================================================================ */

#include "alc_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Types
 * ========================================================================== */

#define METRIC_MASK  (ALC_METRIC_MOD - 1)
#define REBASE_LIMIT 682
#define CMETRIC_MAX  4095
#define CMETRIC_MIN  (-4096)

/* Each metric vector carries the 11-bit modulo values and, for the bound
 * check only, the same metrics in plain integers normalized to their maximum. */
typedef struct {
  int mod[ALC_NUM_STATES];
  int ref[ALC_NUM_STATES];
} metric_vec_t;

typedef struct {
  int apr[4];
  int sys[4];
  int par[ALC_NUM_STATES][4];
  int addr;
  int swap;
} step_t;

typedef struct {
  int next[ALC_NUM_STATES][4];
  int pred_state[ALC_NUM_STATES][4];
  int pred_z[ALC_NUM_STATES][4];
  int y[ALC_NUM_STATES][4];
  int w[ALC_NUM_STATES][4];
} trellis_t;

typedef struct {
  alc_ctx_t    *ctx;
  trellis_t     trellis;
  int           n;
  step_t       *steps;
  metric_vec_t *alpha;
  metric_vec_t  carry_alpha[2];
  metric_vec_t  carry_beta[2];
  metric_vec_t  boundary[2][ALC_MAX_WINDOWS];
  int8_t        e_ram[2][ALC_ABS_MAX_COUPLES][3];
} decoder_t;

/* ==========================================================================
 * Small helpers
 * ========================================================================== */

static int saturate(int value, int limit) {
  return value > limit ? limit : (value < -limit ? -limit : value);
}

static int round_shift(int value, int shift) {
  int half = 1 << (shift - 1);
  return value < 0 ? -((-value + half) >> shift) : ((value + half) >> shift);
}

static int signed11(int value) {
  value &= METRIC_MASK;
  return value >= ALC_METRIC_HALF ? value - ALC_METRIC_MOD : value;
}

static uint8_t swap_couple(uint8_t z) { return (uint8_t)(((z & 1) << 1) | ((z >> 1) & 1)); }

static void bound_error(decoder_t *decoder, const char *what) {
  if (decoder->ctx->res.bound_errors == 0) {
    fprintf(stderr, "alc_model: bound violated (%s)\n", what);
  }
  decoder->ctx->res.bound_errors++;
}

static void build_trellis(const alc_profile_t *prof, trellis_t *trellis) {
  int count[ALC_NUM_STATES] = {0};
  int s;
  int z;
  for (s = 0; s < ALC_NUM_STATES; s++) {
    for (z = 0; z < 4; z++) {
      int next                               = alc_next_state(prof, s, z);
      trellis->next[s][z]                    = next;
      trellis->y[s][z]                       = alc_parity(prof, s, z, prof->y_taps);
      trellis->w[s][z]                       = alc_parity(prof, s, z, prof->w_taps);
      trellis->pred_state[next][count[next]] = s;
      trellis->pred_z[next][count[next]]     = z;
      count[next]++;
    }
  }
}

/* ==========================================================================
 * Modulo maximum
 * ========================================================================== */

static int max_mod(decoder_t *decoder, const int *mod, const int *ref, int count, int *ref_out) {
  int best = mod[0];
  int i;
  for (i = 1; i < count; i++) {
    if (((mod[i] - best) & METRIC_MASK) < ALC_METRIC_HALF) {
      best = mod[i];
    }
  }
  if (decoder->ctx->check_bound) {
    int high = ref[0];
    int low  = ref[0];
    for (i = 1; i < count; i++) {
      high = ref[i] > high ? ref[i] : high;
      low  = ref[i] < low ? ref[i] : low;
    }
    if (high - low >= ALC_METRIC_HALF) {
      bound_error(decoder, "candidate spread");
    }
    *ref_out = high;
  }
  return best;
}

static void finish_vector(decoder_t *decoder, metric_vec_t *vec) {
  int high;
  int s;
  if (!decoder->ctx->check_bound) {
    return;
  }
  high = vec->ref[0];
  for (s = 1; s < ALC_NUM_STATES; s++) {
    high = vec->ref[s] > high ? vec->ref[s] : high;
  }
  for (s = 0; s < ALC_NUM_STATES; s++) {
    vec->ref[s] -= high;
    if (((vec->mod[s] - vec->mod[0]) - (vec->ref[s] - vec->ref[0])) & METRIC_MASK) {
      bound_error(decoder, "modulo metric differs from reference");
    }
  }
}

/* ==========================================================================
 * Recursion steps
 * ========================================================================== */

static int gamma_of(const step_t *step, int state, int z) {
  return step->apr[z] + step->sys[z] + step->par[state][z];
}

static void forward_step(decoder_t *decoder, const metric_vec_t *in, const step_t *step,
                         metric_vec_t *out) {
  const trellis_t *trellis = &decoder->trellis;
  int              next;
  int              i;
  for (next = 0; next < ALC_NUM_STATES; next++) {
    int mod[4];
    int ref[4];
    for (i = 0; i < 4; i++) {
      int state = trellis->pred_state[next][i];
      int g     = gamma_of(step, state, trellis->pred_z[next][i]);
      mod[i]    = (in->mod[state] + g) & METRIC_MASK;
      ref[i]    = in->ref[state] + g;
    }
    out->mod[next] = max_mod(decoder, mod, ref, 4, &out->ref[next]);
  }
  finish_vector(decoder, out);
}

static void backward_step(decoder_t *decoder, const metric_vec_t *in, const step_t *step,
                          metric_vec_t *out) {
  const trellis_t *trellis = &decoder->trellis;
  int              state;
  int              z;
  for (state = 0; state < ALC_NUM_STATES; state++) {
    int mod[4];
    int ref[4];
    for (z = 0; z < 4; z++) {
      int next = trellis->next[state][z];
      int g    = gamma_of(step, state, z);
      mod[z]   = (in->mod[next] + g) & METRIC_MASK;
      ref[z]   = in->ref[next] + g;
    }
    out->mod[state] = max_mod(decoder, mod, ref, 4, &out->ref[state]);
  }
  finish_vector(decoder, out);
}

/* ==========================================================================
 * Step inputs of one half-iteration
 * ========================================================================== */

static void build_steps(decoder_t *decoder, int dec2, int h) {
  alc_ctx_t       *ctx     = decoder->ctx;
  const trellis_t *trellis = &decoder->trellis;
  int              n       = decoder->n;
  int              i;
  int              s;
  int              z;

  for (i = 0; i < n; i++) {
    step_t *step = &decoder->steps[i];
    int     k;
    int     swap;
    int     a;
    int     b;
    int     y;
    int     w;
    int     la = 0;
    int     lb = 0;
    int     lc = 0;

    if (!dec2) {
      k    = i;
      swap = 0;
      a    = ctx->chan[k][ALC_STREAM_A];
      b    = ctx->chan[k][ALC_STREAM_B];
      y    = ctx->chan[k][ALC_STREAM_Y1];
      w    = ctx->chan[k][ALC_STREAM_W1];
      if (h > 1) {
        la = decoder->e_ram[1][k][0];
        lb = decoder->e_ram[1][k][1];
        lc = decoder->e_ram[1][k][2];
      }
    } else {
      k    = alc_perm_addr(&ctx->prof, n, i);
      swap = alc_perm_swap(&ctx->prof, i);
      a    = ctx->chan[k][swap ? ALC_STREAM_B : ALC_STREAM_A];
      b    = ctx->chan[k][swap ? ALC_STREAM_A : ALC_STREAM_B];
      y    = ctx->chan[i][ALC_STREAM_Y2];
      w    = ctx->chan[i][ALC_STREAM_W2];
      la   = decoder->e_ram[0][k][swap ? 1 : 0];
      lb   = decoder->e_ram[0][k][swap ? 0 : 1];
      lc   = decoder->e_ram[0][k][2];
    }
    step->addr = k;
    step->swap = swap;

    /* a-priori vector */
    if (h == 1) {
      for (z = 0; z < 4; z++) {
        step->apr[z] = 0;
      }
    } else {
      int v[4];
      int top;
      v[0] = 0;
      v[1] = -la;
      v[2] = -lb;
      v[3] = -lc;
      top  = v[0];
      for (z = 1; z < 4; z++) {
        top = v[z] > top ? v[z] : top;
      }
      for (z = 0; z < 4; z++) {
        int relative = v[z] - top;
        step->apr[z] = relative < ALC_APR_CLIP ? ALC_APR_CLIP : relative;
      }
    }

    /* branch terms */
    for (z = 0; z < 4; z++) {
      step->sys[z] = -((((z >> 1) & 1) * a) + ((z & 1) * b));
      for (s = 0; s < ALC_NUM_STATES; s++) {
        step->par[s][z] = -(trellis->y[s][z] * y + trellis->w[s][z] * w);
      }
    }
  }
}

/* ==========================================================================
 * Extrinsic and decision of one step
 * ========================================================================== */

static void extrinsic_step(decoder_t *decoder, const metric_vec_t *alpha,
                           const metric_vec_t *beta, const step_t *step, int dec2, int h) {
  alc_ctx_t       *ctx     = decoder->ctx;
  const trellis_t *trellis = &decoder->trellis;
  int              rebased_alpha[ALC_NUM_STATES];
  int              rebased_beta[ALC_NUM_STATES];
  int              couple[4];
  int              llr[3];
  int              scale = (int)ctx->prof.scale[((h - 1) / 2) & (ALC_NUM_SCALES - 1)];
  int              best;
  int              best_z;
  int              s;
  int              z;

  /* rebase on state 0 */
  for (s = 0; s < ALC_NUM_STATES; s++) {
    rebased_alpha[s] = signed11(alpha->mod[s] - alpha->mod[0]);
    rebased_beta[s]  = signed11(beta->mod[s] - beta->mod[0]);
    if (rebased_alpha[s] > REBASE_LIMIT || rebased_alpha[s] < -REBASE_LIMIT ||
        rebased_beta[s] > REBASE_LIMIT || rebased_beta[s] < -REBASE_LIMIT) {
      bound_error(decoder, "rebased metric range");
    }
  }

  /* couple metrics */
  for (z = 0; z < 4; z++) {
    int q = 0;
    for (s = 0; s < ALC_NUM_STATES; s++) {
      int v = rebased_alpha[s] + step->par[s][z] + rebased_beta[trellis->next[s][z]];
      if (s == 0 || v > q) {
        q = v;
      }
    }
    if (q > CMETRIC_MAX || q < CMETRIC_MIN) {
      bound_error(decoder, "couple metric range");
    }
    couple[z] = q;
  }

  /* scaled extrinsics */
  for (z = 1; z < 4; z++) {
    int e      = couple[0] - couple[z];
    int v      = e * scale;
    llr[z - 1] = saturate(round_shift(v, 4), ALC_LLR_MAX);
  }

  /* decision, lowest z on ties */
  best   = step->apr[0] + step->sys[0] + couple[0];
  best_z = 0;
  for (z = 1; z < 4; z++) {
    int p = step->apr[z] + step->sys[z] + couple[z];
    if (p > best) {
      best   = p;
      best_z = z;
    }
  }

  /* writes at the natural address */
  if (dec2 && step->swap) {
    int t  = llr[0];
    llr[0] = llr[1];
    llr[1] = t;
    best_z = swap_couple((uint8_t)best_z);
  }
  for (z = 0; z < 3; z++) {
    decoder->e_ram[dec2][step->addr][z] = (int8_t)llr[z];
    ctx->ext[h - 1][step->addr][z]      = (int8_t)llr[z];
  }
  ctx->dec[h - 1][step->addr] = (uint8_t)best_z;
}

/* ==========================================================================
 * One half-iteration
 * ========================================================================== */

static void half_iteration(decoder_t *decoder, int h) {
  alc_ctx_t   *ctx      = decoder->ctx;
  int          dec2     = (h % 2) == 0;
  int          first    = (h <= 2);
  int          n        = decoder->n;
  int          prologue = (int)ctx->prof.prologue;
  int          window   = (int)ctx->prof.window == 64 ? 64 : 32;
  int          windows  = (n + window - 1) / window;
  metric_vec_t zero;
  metric_vec_t beta_end;
  metric_vec_t beta;
  metric_vec_t next;
  metric_vec_t new_boundary[ALC_MAX_WINDOWS];
  int          m;
  int          i;
  int          w;

  memset(&zero, 0, sizeof(zero));
  build_steps(decoder, dec2, h);

  /* forward start */
  if (first) {
    decoder->alpha[0] = zero;
    for (m = 0; m < prologue; m++) {
      int pos = ((m - prologue) % n + n) % n;
      forward_step(decoder, &decoder->alpha[0], &decoder->steps[pos], &next);
      decoder->alpha[0] = next;
    }
  } else {
    decoder->alpha[0] = decoder->carry_alpha[dec2];
  }

  /* forward main pass */
  for (i = 0; i < n; i++) {
    forward_step(decoder, &decoder->alpha[i], &decoder->steps[i], &decoder->alpha[i + 1]);
  }

  /* backward start */
  if (first) {
    beta_end = zero;
    for (m = 0; m < prologue; m++) {
      int pos = ((prologue - 1 - m) % n + n) % n;
      backward_step(decoder, &beta_end, &decoder->steps[pos], &next);
      beta_end = next;
    }
  } else {
    beta_end = decoder->carry_beta[dec2];
  }

  /* windows, ascending, each backward */
  for (w = 0; w < windows; w++) {
    int start = w * window;
    int end   = start + window < n ? start + window : n;
    if (w == windows - 1) {
      beta = beta_end;
    } else if (first) {
      beta = zero;
    } else {
      beta = decoder->boundary[dec2][w + 1];
    }
    for (i = end - 1; i >= start; i--) {
      extrinsic_step(decoder, &decoder->alpha[i], &beta, &decoder->steps[i], dec2, h);
      backward_step(decoder, &beta, &decoder->steps[i], &next);
      beta = next;
    }
    new_boundary[w] = beta;
  }

  /* carry-over for the next half-iteration of this decoder */
  for (w = 0; w < windows; w++) {
    decoder->boundary[dec2][w] = new_boundary[w];
  }
  decoder->carry_alpha[dec2] = decoder->alpha[n];
  decoder->carry_beta[dec2]  = new_boundary[0];
}

/* ==========================================================================
 * Early stop
 * ========================================================================== */

static int stop_rule(const alc_ctx_t *ctx, int h) {
  int mode   = (int)ctx->desc.es_mode;
  int n      = (int)ctx->desc.n;
  int stable = 0;
  int crc    = 0;

  if (mode == ALC_ES_OFF) {
    return 0;
  }
  if ((mode == ALC_ES_STABLE || mode == ALC_ES_EITHER) && h >= 2) {
    stable = memcmp(ctx->dec[h - 1], ctx->dec[h - 2], (size_t)n) == 0;
  }
  if ((mode == ALC_ES_CRC || mode == ALC_ES_EITHER) && ctx->prof.crc_len != 0) {
    crc = alc_crc_bits(&ctx->prof, ctx->dec[h - 1], n) == 0;
  }
  return stable || crc;
}

/* ==========================================================================
 * Re-encoder
 * ========================================================================== */

int alc_s0n_linear(const alc_ctx_t *ctx, const uint8_t *couples) {
  const alc_profile_t *prof   = &ctx->prof;
  int                  n      = (int)ctx->desc.n;
  int                  period = (int)prof->period;
  int                  power[ALC_MAX_PERIOD][ALC_NUM_STATES];
  int                  state  = 0;
  int                  e;
  int                  s;
  int                  i;

  if (period == 0) {
    return -1;
  }
  for (s = 0; s < ALC_NUM_STATES; s++) {
    power[0][s] = s;
  }
  for (e = 1; e < period; e++) {
    for (s = 0; s < ALC_NUM_STATES; s++) {
      power[e][s] = alc_next_state(prof, power[e - 1][s], 0);
    }
  }
  for (i = 0; i < n; i++) {
    int a         = (couples[i] >> 1) & 1;
    int b         = couples[i] & 1;
    int injection = ((a ^ b) << 2) | (b << 1) | b;
    state ^= power[(n - 1 - i) % period][injection];
  }
  return state;
}

void alc_reencode(alc_ctx_t *ctx) {
  const alc_profile_t *prof = &ctx->prof;
  int                  n    = (int)ctx->desc.n;
  const uint8_t       *natural;
  uint8_t              inter[ALC_ABS_MAX_COUPLES];
  int                  s0n[2];
  int                  sc[2];
  int                  state[2];
  int                  errors = 0;
  int                  k;
  int                  s;

  if (ctx->desc.reenc_mode != ALC_REENC_MOTHER && ctx->desc.reenc_mode != ALC_REENC_PUNCTURE) {
    return;
  }
  natural = ctx->dec[ctx->res.half_iters - 1];
  alc_interleave(ctx, natural, inter);

  /* pass 1 */
  state[0] = 0;
  state[1] = 0;
  for (k = 0; k < n; k++) {
    state[0] = alc_next_state(prof, state[0], natural[k]);
    state[1] = alc_next_state(prof, state[1], inter[k]);
  }
  s0n[0] = state[0];
  s0n[1] = state[1];
  sc[0]  = alc_circ_state(ctx, s0n[0]);
  sc[1]  = alc_circ_state(ctx, s0n[1]);

  /* pass 2 */
  state[0] = sc[0];
  state[1] = sc[1];
  for (k = 0; k < n; k++) {
    ctx->code[k][ALC_STREAM_A]  = (uint8_t)((natural[k] >> 1) & 1);
    ctx->code[k][ALC_STREAM_B]  = (uint8_t)(natural[k] & 1);
    ctx->code[k][ALC_STREAM_Y1] = (uint8_t)alc_parity(prof, state[0], natural[k], prof->y_taps);
    ctx->code[k][ALC_STREAM_W1] = (uint8_t)alc_parity(prof, state[0], natural[k], prof->w_taps);
    ctx->code[k][ALC_STREAM_Y2] = (uint8_t)alc_parity(prof, state[1], inter[k], prof->y_taps);
    ctx->code[k][ALC_STREAM_W2] = (uint8_t)alc_parity(prof, state[1], inter[k], prof->w_taps);
    state[0]                    = alc_next_state(prof, state[0], natural[k]);
    state[1]                    = alc_next_state(prof, state[1], inter[k]);
  }

  /* channel errors on transmitted positions */
  for (k = 0; k < n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      if (alc_transmitted(ctx, k, s)) {
        int received = ctx->chan[k][s] < 0 ? 1 : 0;
        errors += received != ctx->code[k][s];
      }
    }
  }

  ctx->res.s0n1        = s0n[0];
  ctx->res.s0n2        = s0n[1];
  ctx->res.sc1         = sc[0];
  ctx->res.sc2         = sc[1];
  ctx->res.enc_end_err = (state[0] != sc[0]) || (state[1] != sc[1]);
  ctx->res.chan_errors = errors;
}

/* ==========================================================================
 * Job
 * ========================================================================== */

int alc_decode(alc_ctx_t *ctx) {
  decoder_t *decoder;
  int        status = alc_validate(ctx, ctx->max_couples);
  int        halves;
  int        stopped = 0;
  int        h;

  alc_clear_job(ctx);
  if (status != ALC_ST_OK) {
    ctx->res.status = status;
    return status;
  }

  decoder = (decoder_t *)calloc(1, sizeof(decoder_t));
  if (decoder == NULL) {
    return -1;
  }
  decoder->ctx   = ctx;
  decoder->n     = (int)ctx->desc.n;
  decoder->steps = (step_t *)calloc((size_t)decoder->n, sizeof(step_t));
  decoder->alpha = (metric_vec_t *)calloc((size_t)decoder->n + 1, sizeof(metric_vec_t));
  if (decoder->steps == NULL || decoder->alpha == NULL) {
    free(decoder->steps);
    free(decoder->alpha);
    free(decoder);
    return -1;
  }
  build_trellis(&ctx->prof, &decoder->trellis);

  /* half-iterations */
  halves = 2 * (int)ctx->desc.iterations;
  for (h = 1; h <= halves; h++) {
    half_iteration(decoder, h);
    ctx->res.half_iters = h;
    if (stop_rule(ctx, h)) {
      stopped = 1;
      break;
    }
  }
  ctx->half_run      = ctx->res.half_iters;
  ctx->res.last_dec2 = (ctx->res.half_iters % 2) == 0;
  ctx->res.status    = (ctx->desc.es_mode != ALC_ES_OFF && !stopped) ? ALC_ST_NOT_CONVERGED
                                                                      : ALC_ST_OK;

  /* final CRC */
  if (ctx->prof.crc_len != 0) {
    ctx->res.crc_checked = 1;
    ctx->res.crc_value = alc_crc_bits(&ctx->prof, ctx->dec[ctx->res.half_iters - 1], decoder->n);
    ctx->res.crc_pass  = ctx->res.crc_value == 0;
  }

  alc_reencode(ctx);
  alc_build_outputs(ctx);

  free(decoder->steps);
  free(decoder->alpha);
  free(decoder);
  return ctx->res.status;
}
