/* ============================================================================
 * alc_model.c : model context, validation, stimulus and layouts
 * ============================================================================ */

#include "alc_model.h"

#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Context
 * ========================================================================== */

static void streams_stale(alc_ctx_t *ctx) {
  int r;
  for (r = 0; r < ALC_MAX_REPLICAS; r++) {
    ctx->stream_len[r] = -1;
  }
}

alc_ctx_t *alc_new(void) {
  alc_ctx_t *ctx = (alc_ctx_t *)calloc(1, sizeof(alc_ctx_t));
  if (ctx != NULL) {
    ctx->max_couples = ALC_ABS_MAX_COUPLES;
    ctx->addr_width  = 40;
    ctx->check_bound = 1;
    streams_stale(ctx);
  }
  return ctx;
}

void alc_free(alc_ctx_t *ctx) { free(ctx); }

void alc_clear_job(alc_ctx_t *ctx) {
  memset(&ctx->res, 0, sizeof(ctx->res));
  memset(ctx->ext, 0, sizeof(ctx->ext));
  memset(ctx->dec, 0, sizeof(ctx->dec));
  memset(ctx->code, 0, sizeof(ctx->code));
  memset(ctx->out, 0, sizeof(ctx->out));
  ctx->out_len[0] = 0;
  ctx->out_len[1] = 0;
  ctx->half_run   = 0;
}

void alc_set_check_bound(alc_ctx_t *ctx, int enable) { ctx->check_bound = enable; }

/* ==========================================================================
 * Field access by name
 * ========================================================================== */

static int field_is(const char *field, const char *name) { return strcmp(field, name) == 0; }

int alc_prof_set(alc_ctx_t *ctx, const char *field, int index, int64_t value) {
  alc_profile_t *prof = &ctx->prof;
  uint32_t       v    = (uint32_t)value;

  streams_stale(ctx);
  if (field_is(field, "fb_taps")) {
    prof->fb_taps = v & 0x7u;
  } else if (field_is(field, "y_taps")) {
    prof->y_taps = v & 0xFu;
  } else if (field_is(field, "w_taps")) {
    prof->w_taps = v & 0xFu;
  } else if (field_is(field, "period")) {
    prof->period = v & 0x7u;
  } else if (field_is(field, "swap_en")) {
    prof->swap_en = v & 0x1u;
  } else if (field_is(field, "window")) {
    if (v != 32 && v != 64) {
      return -1;
    }
    prof->window = v;
  } else if (field_is(field, "prologue")) {
    prof->prologue = v & 0x7Fu;
  } else if (field_is(field, "p0")) {
    prof->p0 = v & 0x7FFu;
  } else if (field_is(field, "q")) {
    if (index < 0 || index > 3) {
      return -1;
    }
    prof->q[index] = v & 0x7FFu;
  } else if (field_is(field, "scale")) {
    if (index < 0 || index >= ALC_NUM_SCALES) {
      return -1;
    }
    prof->scale[index] = v & 0x1Fu;
  } else if (field_is(field, "mask_period")) {
    if (index < 0 || index >= ALC_NUM_MASKS) {
      return -1;
    }
    prof->mask_period[index] = v & 0x3Fu;
  } else if (field_is(field, "mask_bits")) {
    if (index < 0 || index >= ALC_NUM_MASKS * ALC_NUM_STREAMS) {
      return -1;
    }
    prof->mask_bits[index / ALC_NUM_STREAMS][index % ALC_NUM_STREAMS] = v;
  } else if (field_is(field, "circ")) {
    if (index < 0 || index >= 8 * ALC_NUM_STATES) {
      return -1;
    }
    prof->circ[index / ALC_NUM_STATES][index % ALC_NUM_STATES] = v & 0x7u;
  } else if (field_is(field, "circ_valid")) {
    prof->circ_valid = v & 0x7Fu;
  } else if (field_is(field, "crc_poly")) {
    prof->crc_poly = v;
  } else if (field_is(field, "crc_init")) {
    prof->crc_init = v;
  } else if (field_is(field, "crc_len")) {
    prof->crc_len = v & 0x3Fu;
  } else if (field_is(field, "enabled")) {
    prof->enabled = v & 0x1u;
  } else {
    return -1;
  }
  return 0;
}

/* Address fields take bits 31:0 by their own name and bits 63:32 with the
 * suffix _hi, because the DPI value argument is 32 bits wide. */
static int set_addr(uint64_t *addr, const char *field, const char *name, int64_t value) {
  size_t len = strlen(name);
  if (strncmp(field, name, len) != 0) {
    return 0;
  }
  if (field[len] == '\0') {
    *addr = (*addr & 0xFFFFFFFF00000000ull) | ((uint64_t)value & 0xFFFFFFFFull);
    return 1;
  }
  if (strcmp(field + len, "_hi") == 0) {
    *addr = (*addr & 0xFFFFFFFFull) | (((uint64_t)value & 0xFFFFFFFFull) << 32);
    return 1;
  }
  return 0;
}

int alc_desc_set(alc_ctx_t *ctx, const char *field, int64_t value) {
  alc_desc_t *desc = &ctx->desc;
  uint32_t    v    = (uint32_t)value;

  streams_stale(ctx);
  if (field_is(field, "n")) {
    desc->n = v & 0xFFFu;
  } else if (field_is(field, "profile")) {
    desc->profile = v & 0x7u;
  } else if (field_is(field, "mask")) {
    desc->mask = v & 0x7u;
  } else if (field_is(field, "iterations")) {
    desc->iterations = v & 0x1Fu;
  } else if (field_is(field, "es_mode")) {
    desc->es_mode = v & 0x3u;
  } else if (field_is(field, "llr_width")) {
    desc->llr_width = v & 0xFu;
  } else if (field_is(field, "lsb_scale")) {
    desc->lsb_scale = v & 0x3Fu;
  } else if (field_is(field, "replicas")) {
    desc->replicas = v & 0x7u;
  } else if (field_is(field, "reenc_mode")) {
    desc->reenc_mode = v & 0x3u;
  } else if (field_is(field, "tag")) {
    desc->tag = v;
  } else if (field_is(field, "addr_width")) {
    ctx->addr_width = (int)v;
  } else if (set_addr(&desc->llr_addr[0], field, "llr_addr0", value) ||
             set_addr(&desc->llr_addr[1], field, "llr_addr1", value) ||
             set_addr(&desc->llr_addr[2], field, "llr_addr2", value) ||
             set_addr(&desc->llr_addr[3], field, "llr_addr3", value) ||
             set_addr(&desc->dec_addr, field, "dec_addr", value) ||
             set_addr(&desc->code_addr, field, "code_addr", value)) {
    return 0;
  } else {
    return -1;
  }
  return 0;
}

int alc_result_get(const alc_ctx_t *ctx, const char *field, int64_t *value) {
  const alc_result_t *res = &ctx->res;

  if (field_is(field, "status")) {
    *value = res->status;
  } else if (field_is(field, "half_iters")) {
    *value = res->half_iters;
  } else if (field_is(field, "crc_checked")) {
    *value = res->crc_checked;
  } else if (field_is(field, "crc_pass")) {
    *value = res->crc_pass;
  } else if (field_is(field, "crc_value")) {
    *value = (int64_t)res->crc_value;
  } else if (field_is(field, "enc_end_err")) {
    *value = res->enc_end_err;
  } else if (field_is(field, "chan_errors")) {
    *value = res->chan_errors;
  } else if (field_is(field, "s0n1")) {
    *value = res->s0n1;
  } else if (field_is(field, "s0n2")) {
    *value = res->s0n2;
  } else if (field_is(field, "sc1")) {
    *value = res->sc1;
  } else if (field_is(field, "sc2")) {
    *value = res->sc2;
  } else if (field_is(field, "last_dec2")) {
    *value = res->last_dec2;
  } else if (field_is(field, "bound_errors")) {
    *value = res->bound_errors;
  } else {
    *value = 0;
    return -1;
  }
  return 0;
}

/* ==========================================================================
 * DVB-RCS reference profile
 * ========================================================================== */

static const uint8_t dvbrcs_circ[7][ALC_NUM_STATES] = {
    {0, 0, 0, 0, 0, 0, 0, 0}, {0, 6, 4, 2, 7, 1, 3, 5}, {0, 3, 7, 4, 5, 6, 2, 1},
    {0, 5, 3, 6, 2, 7, 1, 4}, {0, 4, 1, 5, 6, 2, 7, 3}, {0, 2, 5, 7, 1, 3, 4, 6},
    {0, 7, 6, 1, 3, 4, 5, 2}};

void alc_prof_dvbrcs(alc_ctx_t *ctx, int n, int p0, int p1, int p2, int p3) {
  alc_profile_t *prof = &ctx->prof;
  int            row;
  int            state;
  int            i;

  memset(prof, 0, sizeof(*prof));
  streams_stale(ctx);
  prof->enabled  = 1;
  prof->fb_taps  = 0x5;
  prof->y_taps   = 0xD;
  prof->w_taps   = 0x9;
  prof->period   = 7;
  prof->swap_en  = 1;
  prof->window   = 32;
  prof->prologue = 64;

  /* permutation */
  prof->p0   = (uint32_t)(p0 % n);
  prof->q[0] = (uint32_t)(1 % n);
  prof->q[1] = (uint32_t)((1 + n / 2 + p1) % n);
  prof->q[2] = (uint32_t)((1 + p2) % n);
  prof->q[3] = (uint32_t)((1 + n / 2 + p3) % n);

  /* circulation */
  for (row = 1; row < 7; row++) {
    for (state = 0; state < ALC_NUM_STATES; state++) {
      prof->circ[row][state] = dvbrcs_circ[row][state];
    }
  }
  prof->circ_valid = 0x7E;

  for (i = 0; i < ALC_NUM_SCALES; i++) {
    prof->scale[i] = 12;
  }

  /* masks 0 to 2: rates 1/3, 4/5 and 6/7 */
  prof->mask_period[0] = 1;
  for (i = 0; i < ALC_NUM_STREAMS; i++) {
    prof->mask_bits[0][i] = 0x1;
  }
  prof->mask_period[1]                = 4;
  prof->mask_bits[1][ALC_STREAM_A]    = 0xF;
  prof->mask_bits[1][ALC_STREAM_B]    = 0xF;
  prof->mask_bits[1][ALC_STREAM_Y1]   = 0x1;
  prof->mask_bits[1][ALC_STREAM_Y2]   = 0x1;
  prof->mask_period[2]                = 6;
  prof->mask_bits[2][ALC_STREAM_A]    = 0x3F;
  prof->mask_bits[2][ALC_STREAM_B]    = 0x3F;
  prof->mask_bits[2][ALC_STREAM_Y1]   = 0x1;
  prof->mask_bits[2][ALC_STREAM_Y2]   = 0x1;
}

/* ==========================================================================
 * Code helpers
 * ========================================================================== */

int alc_next_state(const alc_profile_t *prof, int state, int z) {
  int s1 = (state >> 2) & 1;
  int s2 = (state >> 1) & 1;
  int s3 = state & 1;
  int a  = (z >> 1) & 1;
  int b  = z & 1;
  int f  = (int)prof->fb_taps;
  int t  = a ^ b ^ (f & 1 & s1) ^ ((f >> 1) & 1 & s2) ^ ((f >> 2) & 1 & s3);
  return (t << 2) | ((s1 ^ b) << 1) | (s2 ^ b);
}

int alc_parity(const alc_profile_t *prof, int state, int z, uint32_t taps) {
  int s1 = (state >> 2) & 1;
  int s2 = (state >> 1) & 1;
  int s3 = state & 1;
  int t  = (alc_next_state(prof, state, z) >> 2) & 1;
  int g  = (int)taps;
  return (g & 1 & t) ^ ((g >> 1) & 1 & s1) ^ ((g >> 2) & 1 & s2) ^ ((g >> 3) & 1 & s3);
}

int alc_perm_addr(const alc_profile_t *prof, int n, int j) {
  int64_t v = (int64_t)prof->p0 * j + prof->q[j % 4];
  return (int)(v % n);
}

int alc_perm_swap(const alc_profile_t *prof, int j) { return prof->swap_en && (j % 2 == 0); }

int alc_transmitted(const alc_ctx_t *ctx, int k, int stream) {
  const alc_profile_t *prof   = &ctx->prof;
  uint32_t             mask   = ctx->desc.mask;
  uint32_t             period;
  if (mask >= ALC_NUM_MASKS) {
    return 0;
  }
  period = ctx->prof.mask_period[mask];
  if (period == 0 || period > ALC_MASK_LEN) {
    return 0;
  }
  return (int)((prof->mask_bits[mask][stream] >> (k % period)) & 1u);
}

uint32_t alc_crc_bits(const alc_profile_t *prof, const uint8_t *z, int n) {
  int      len = (int)prof->crc_len;
  uint64_t top;
  uint64_t all;
  uint64_t c;
  int      k;
  int      bit;

  if (len == 0 || len > 32) {
    return 0;
  }
  all = (len == 32) ? 0xFFFFFFFFull : ((1ull << len) - 1);
  top = 1ull << (len - 1);
  c   = prof->crc_init & all;
  for (k = 0; k < n; k++) {
    for (bit = 1; bit >= 0; bit--) {
      uint64_t x        = (uint64_t)((z[k] >> bit) & 1);
      uint64_t feedback = x ^ ((c & top) ? 1u : 0u);
      c                 = (c << 1) & all;
      if (feedback) {
        c ^= prof->crc_poly & all;
      }
    }
  }
  return (uint32_t)c;
}

/* ==========================================================================
 * Circulation table
 * ========================================================================== */

static int zero_steps(const alc_profile_t *prof, int state, int steps) {
  int i;
  for (i = 0; i < steps; i++) {
    state = alc_next_state(prof, state, 0);
  }
  return state;
}

int alc_fb_period(uint32_t fb_taps) {
  alc_profile_t prof;
  int           period;
  int           state;

  memset(&prof, 0, sizeof(prof));
  prof.fb_taps = fb_taps & 0x7u;
  for (period = 1; period <= ALC_MAX_PERIOD; period++) {
    for (state = 0; state < ALC_NUM_STATES; state++) {
      if (zero_steps(&prof, state, period) != state) {
        break;
      }
    }
    if (state == ALC_NUM_STATES) {
      return period;
    }
  }
  return 0;
}

/* Row r is valid when S -> S ^ G^r S is a bijection, that is when I + G^r
 * is invertible, and it then holds the inverse image of every S0_N. */
uint32_t alc_circ_table(alc_profile_t *prof) {
  int row;
  int state;

  memset(prof->circ, 0, sizeof(prof->circ));
  prof->circ_valid = 0;
  for (row = 0; row < (int)prof->period && row < ALC_MAX_PERIOD; row++) {
    int hits[ALC_NUM_STATES] = {0};
    int bijective            = 1;
    for (state = 0; state < ALC_NUM_STATES; state++) {
      int image = state ^ zero_steps(prof, state, row);
      hits[image]++;
      prof->circ[row][image] = (uint32_t)state;
    }
    for (state = 0; state < ALC_NUM_STATES; state++) {
      bijective &= (hits[state] == 1);
    }
    if (bijective) {
      prof->circ_valid |= 1u << row;
    } else {
      memset(prof->circ[row], 0, sizeof(prof->circ[row]));
    }
  }
  return prof->circ_valid;
}

/* ==========================================================================
 * Validation
 * ========================================================================== */

static uint32_t gcd_u32(uint32_t a, uint32_t b) {
  while (b != 0) {
    uint32_t t = a % b;
    a          = b;
    b          = t;
  }
  return a;
}

static int perm_accepted(const alc_profile_t *prof, uint32_t n) {
  int r;
  if (n % 4 == 0) {
    int seen = 0;
    if (gcd_u32(prof->p0, n / 4) != 1) {
      return 0;
    }
    for (r = 0; r < 4; r++) {
      int residue = (int)((prof->p0 * (uint32_t)r + prof->q[r]) % 4);
      if (seen & (1 << residue)) {
        return 0;
      }
      seen |= 1 << residue;
    }
    return 1;
  }
  for (r = 1; r < 4; r++) {
    if (prof->q[r] != prof->q[0]) {
      return 0;
    }
  }
  return gcd_u32(prof->p0, n) == 1;
}

static int transmitted_count(const alc_ctx_t *ctx);

/* start and end of a stream of 16-byte beats */
static int addr_bad(uint64_t addr, uint64_t beats, int addr_width) {
  if ((addr & 0xFu) != 0) {
    return 1;
  }
  if (addr_width >= 64) {
    return 0;
  }
  return (addr >> addr_width) != 0 ||
         addr + beats * ALC_BEAT_BYTES > (1ull << addr_width);
}

static uint64_t ceil_beats(uint64_t bits) { return (bits + 127) / 128; }

int alc_validate(alc_ctx_t *ctx, int max_couples) {
  const alc_profile_t *prof = &ctx->prof;
  const alc_desc_t    *desc = &ctx->desc;
  uint32_t             r;
  uint64_t             values;
  uint64_t             llr_beats;
  uint64_t             dec_beats;
  uint64_t             code_beats;

  ctx->max_couples = max_couples;

  if (desc->n < ALC_MIN_COUPLES || desc->n > (uint32_t)max_couples) {
    return ALC_ST_BAD_LENGTH;
  }
  if (!prof->enabled) {
    return ALC_ST_PROFILE_DISABLED;
  }
  if (desc->mask >= ALC_NUM_MASKS || prof->mask_period[desc->mask] == 0 ||
      prof->mask_period[desc->mask] > ALC_MASK_LEN) {
    return ALC_ST_BAD_MASK;
  }
  if (desc->iterations == 0 || desc->iterations > ALC_MAX_ITER) {
    return ALC_ST_BAD_ITER;
  }
  if (desc->replicas == 0 || desc->replicas > ALC_MAX_REPLICAS) {
    return ALC_ST_BAD_REPLICA;
  }
  if (desc->llr_width < 4 || desc->llr_width > 8) {
    return ALC_ST_BAD_LLR_FORMAT;
  }
  if (desc->reenc_mode == ALC_REENC_RSVD ||
      ((desc->es_mode == ALC_ES_CRC || desc->es_mode == ALC_ES_EITHER) && prof->crc_len == 0) ||
      prof->crc_len > 32) {
    return ALC_ST_BAD_MODE;
  }
  if (prof->period == 0 || prof->prologue > ALC_MAX_PROLOGUE) {
    return ALC_ST_BAD_CODE;
  }
  if (prof->p0 >= desc->n || prof->q[0] >= desc->n || prof->q[1] >= desc->n ||
      prof->q[2] >= desc->n || prof->q[3] >= desc->n || !perm_accepted(prof, desc->n)) {
    return ALC_ST_BAD_PERMUTATION;
  }
  if (((prof->circ_valid >> (desc->n % prof->period)) & 1u) == 0) {
    return ALC_ST_BAD_CIRCULATION;
  }

  /* stream lengths in beats, the mask is valid here */
  values     = (uint64_t)transmitted_count(ctx);
  llr_beats  = ceil_beats(values * desc->llr_width);
  dec_beats  = ceil_beats(2 * (uint64_t)desc->n);
  code_beats = (desc->reenc_mode == ALC_REENC_MOTHER) ? ceil_beats(6 * (uint64_t)desc->n) :
                                                        ceil_beats(values);
  for (r = 0; r < desc->replicas; r++) {
    if (addr_bad(desc->llr_addr[r], llr_beats, ctx->addr_width)) {
      return ALC_ST_BAD_ADDRESS;
    }
  }
  if (addr_bad(desc->dec_addr, dec_beats, ctx->addr_width) ||
      (desc->reenc_mode != ALC_REENC_OFF &&
       addr_bad(desc->code_addr, code_beats, ctx->addr_width))) {
    return ALC_ST_BAD_ADDRESS;
  }
  return ALC_ST_OK;
}

/* ==========================================================================
 * Tail-biting encoder for stimulus
 * ========================================================================== */

static int encode_one(const alc_ctx_t *ctx, int state, const uint8_t *couples, int n,
                      uint8_t parity[][2]) {
  const alc_profile_t *prof = &ctx->prof;
  int                  i;
  for (i = 0; i < n; i++) {
    if (parity != NULL) {
      parity[i][0] = (uint8_t)alc_parity(prof, state, couples[i], prof->y_taps);
      parity[i][1] = (uint8_t)alc_parity(prof, state, couples[i], prof->w_taps);
    }
    state = alc_next_state(prof, state, couples[i]);
  }
  return state;
}

static uint8_t swap_couple(uint8_t z) { return (uint8_t)(((z & 1) << 1) | ((z >> 1) & 1)); }

void alc_interleave(const alc_ctx_t *ctx, const uint8_t *natural, uint8_t *interleaved) {
  int n = (int)ctx->desc.n;
  int j;
  for (j = 0; j < n; j++) {
    uint8_t z      = natural[alc_perm_addr(&ctx->prof, n, j)];
    interleaved[j] = alc_perm_swap(&ctx->prof, j) ? swap_couple(z) : z;
  }
}

int alc_circ_state(const alc_ctx_t *ctx, int s0n) {
  const alc_profile_t *prof = &ctx->prof;
  uint32_t             row  = prof->period ? ctx->desc.n % prof->period : 0;
  return (int)prof->circ[row][s0n & 7];
}

int alc_circ_row_valid(const alc_ctx_t *ctx) {
  const alc_profile_t *prof = &ctx->prof;
  if (prof->period == 0) {
    return 0;
  }
  return (int)((prof->circ_valid >> (ctx->desc.n % prof->period)) & 1u);
}

int alc_encode(alc_ctx_t *ctx) {
  uint8_t        parity[2][ALC_ABS_MAX_COUPLES][2];
  uint8_t        inter[ALC_ABS_MAX_COUPLES];
  int            n = (int)ctx->desc.n;
  int            k;
  int            e;
  int            end[2];

  if (n <= 0 || n > ALC_ABS_MAX_COUPLES || !alc_circ_row_valid(ctx)) {
    return -1;
  }
  alc_interleave(ctx, ctx->info, inter);
  for (e = 0; e < 2; e++) {
    const uint8_t *couples = (e == 0) ? ctx->info : inter;
    ctx->enc_s0n[e]        = encode_one(ctx, 0, couples, n, NULL);
    ctx->enc_sc[e]         = alc_circ_state(ctx, ctx->enc_s0n[e]);
    end[e]                 = encode_one(ctx, ctx->enc_sc[e], couples, n, parity[e]);
  }
  for (k = 0; k < n; k++) {
    ctx->cw[k][ALC_STREAM_A]  = (uint8_t)((ctx->info[k] >> 1) & 1);
    ctx->cw[k][ALC_STREAM_B]  = (uint8_t)(ctx->info[k] & 1);
    ctx->cw[k][ALC_STREAM_Y1] = parity[0][k][0];
    ctx->cw[k][ALC_STREAM_W1] = parity[0][k][1];
    ctx->cw[k][ALC_STREAM_Y2] = parity[1][k][0];
    ctx->cw[k][ALC_STREAM_W2] = parity[1][k][1];
  }
  if (end[0] != ctx->enc_sc[0] || end[1] != ctx->enc_sc[1]) {
    return -2;
  }
  return 0;
}

/* ==========================================================================
 * LLR streams and channel values
 * ========================================================================== */

static int transmitted_count(const alc_ctx_t *ctx) {
  int n     = (int)ctx->desc.n;
  int count = 0;
  int k;
  int s;
  for (k = 0; k < n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      count += alc_transmitted(ctx, k, s);
    }
  }
  return count;
}

static int beats_bytes(int bits) { return ((bits + 127) / 128) * ALC_BEAT_BYTES; }

int alc_stream_bytes(const alc_ctx_t *ctx) {
  return beats_bytes(transmitted_count(ctx) * (int)ctx->desc.llr_width);
}

static void put_bits(uint8_t *bytes, int pos, uint32_t value, int width) {
  int i;
  for (i = 0; i < width; i++) {
    if ((value >> i) & 1u) {
      bytes[(pos + i) / 8] |= (uint8_t)(1u << ((pos + i) % 8));
    }
  }
}

static uint32_t get_bits(const uint8_t *bytes, int pos, int width) {
  uint32_t value = 0;
  int      i;
  for (i = 0; i < width; i++) {
    value |= (uint32_t)((bytes[(pos + i) / 8] >> ((pos + i) % 8)) & 1u) << i;
  }
  return value;
}

static int sign_extend(uint32_t value, int width) {
  uint32_t m;
  if (width < 1 || width > 16) {
    return (int)value;
  }
  m = 1u << (width - 1);
  value &= (1u << width) - 1;
  return (int)(value ^ m) - (int)m;
}

int alc_stream_pack(const alc_ctx_t *ctx, int replica, uint8_t *bytes, int size) {
  int n     = (int)ctx->desc.n;
  int width = (int)ctx->desc.llr_width;
  int total = alc_stream_bytes(ctx);
  int pos   = 0;
  int k;
  int s;

  if (total > size || replica < 0 || replica >= ALC_MAX_REPLICAS) {
    return -1;
  }
  memset(bytes, 0, (size_t)total);
  for (k = 0; k < n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      if (alc_transmitted(ctx, k, s)) {
        put_bits(bytes, pos, (uint32_t)ctx->rx[replica][k][s], width);
        pos += width;
      }
    }
  }
  return total;
}

int alc_stream_unpack(alc_ctx_t *ctx, int replica, const uint8_t *bytes, int size) {
  int n     = (int)ctx->desc.n;
  int width = (int)ctx->desc.llr_width;
  int total = alc_stream_bytes(ctx);
  int pos   = 0;
  int k;
  int s;

  if (total > size || replica < 0 || replica >= ALC_MAX_REPLICAS) {
    return -1;
  }
  ctx->stream_len[replica] = -1;
  for (k = 0; k < n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      if (alc_transmitted(ctx, k, s)) {
        ctx->rx[replica][k][s] = (int16_t)sign_extend(get_bits(bytes, pos, width), width);
        pos += width;
      } else {
        ctx->rx[replica][k][s] = 0;
      }
    }
  }
  return total;
}

static int round_shift(int value, int shift) {
  int half = 1 << (shift - 1);
  return value < 0 ? -((-value + half) >> shift) : ((value + half) >> shift);
}

static int saturate(int value, int limit) {
  return value > limit ? limit : (value < -limit ? -limit : value);
}

void alc_derm(alc_ctx_t *ctx) {
  int n     = (int)ctx->desc.n;
  int width = (int)ctx->desc.llr_width;
  int k;
  int s;
  int r;

  for (k = 0; k < n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      int acc = 0;
      if (alc_transmitted(ctx, k, s)) {
        for (r = 0; r < (int)ctx->desc.replicas && r < ALC_MAX_REPLICAS; r++) {
          acc += sign_extend((uint32_t)ctx->rx[r][k][s], width);
        }
      }
      ctx->chan[k][s] =
          (int8_t)saturate(round_shift(acc * (int)ctx->desc.lsb_scale, 3), ALC_CHAN_MAX);
    }
  }
}

/* ==========================================================================
 * Output images
 * ========================================================================== */

void alc_build_outputs(alc_ctx_t *ctx) {
  int     n    = (int)ctx->desc.n;
  int     last = ctx->res.half_iters;
  int     pos  = 0;
  int     k;
  int     s;
  uint8_t *dec = ctx->out[0];
  uint8_t *code = ctx->out[1];

  memset(ctx->out, 0, sizeof(ctx->out));
  ctx->out_len[0] = 0;
  ctx->out_len[1] = 0;
  if (last <= 0) {
    return;
  }

  /* decisions, A at bit 2k */
  for (k = 0; k < n; k++) {
    uint8_t z = ctx->dec[last - 1][k];
    put_bits(dec, 2 * k, (uint32_t)(((z >> 1) & 1) | ((z & 1) << 1)), 2);
  }
  ctx->out_len[0] = beats_bytes(2 * n);

  /* re-encoded bits */
  if (ctx->desc.reenc_mode == ALC_REENC_MOTHER || ctx->desc.reenc_mode == ALC_REENC_PUNCTURE) {
    for (k = 0; k < n; k++) {
      for (s = 0; s < ALC_NUM_STREAMS; s++) {
        if (ctx->desc.reenc_mode == ALC_REENC_MOTHER || alc_transmitted(ctx, k, s)) {
          put_bits(code, pos, ctx->code[k][s], 1);
          pos++;
        }
      }
    }
    ctx->out_len[1] = beats_bytes(pos);
  }
}

/* ==========================================================================
 * Array access
 * ========================================================================== */

void alc_set_info(alc_ctx_t *ctx, const uint8_t *z, int n) {
  int k;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    ctx->info[k] = (uint8_t)(z[k] & 3);
  }
}

void alc_get_cw(const alc_ctx_t *ctx, uint8_t *bits, int n) {
  int k;
  int s;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      bits[k * ALC_NUM_STREAMS + s] = ctx->cw[k][s];
    }
  }
}

void alc_set_chan(alc_ctx_t *ctx, const int8_t *values, int n) {
  int k;
  int s;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      ctx->chan[k][s] = (int8_t)saturate(values[k * ALC_NUM_STREAMS + s], ALC_CHAN_MAX);
    }
  }
}

void alc_set_rx(alc_ctx_t *ctx, int replica, const int16_t *values, int n) {
  int k;
  int s;
  if (replica < 0 || replica >= ALC_MAX_REPLICAS) {
    return;
  }
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      ctx->rx[replica][k][s] = values[k * ALC_NUM_STREAMS + s];
    }
  }
  ctx->stream_len[replica] = -1;
}

void alc_get_chan(const alc_ctx_t *ctx, int8_t *values, int n) {
  int k;
  int s;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      values[k * ALC_NUM_STREAMS + s] = ctx->chan[k][s];
    }
  }
}

void alc_get_dec(const alc_ctx_t *ctx, int half_iter, uint8_t *z, int n) {
  int k;
  int h = half_iter < 1 ? ctx->res.half_iters : half_iter;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    z[k] = (h >= 1 && h <= ALC_MAX_HALF) ? ctx->dec[h - 1][k] : 0;
  }
}

void alc_get_ext(const alc_ctx_t *ctx, int half_iter, int8_t *llr, int n) {
  int k;
  int l;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (l = 0; l < 3; l++) {
      llr[k * 3 + l] =
          (half_iter >= 1 && half_iter <= ALC_MAX_HALF) ? ctx->ext[half_iter - 1][k][l] : 0;
    }
  }
}

void alc_get_code(const alc_ctx_t *ctx, uint8_t *bits, int n) {
  int k;
  int s;
  for (k = 0; k < n && k < ALC_ABS_MAX_COUPLES; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      bits[k * ALC_NUM_STREAMS + s] = ctx->code[k][s];
    }
  }
}

int alc_get_out(const alc_ctx_t *ctx, int which, uint8_t *bytes, int size) {
  int len;
  if (which < 0 || which > 1) {
    return -1;
  }
  len = ctx->out_len[which];
  if (len > size) {
    return -1;
  }
  memcpy(bytes, ctx->out[which], (size_t)len);
  return len;
}
