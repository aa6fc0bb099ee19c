/* ============================================================================
 * alc_model_test.c : self-tests of the bit-true model
 * ============================================================================ */

#include "alc_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* ==========================================================================
 * Checking
 * ========================================================================== */

static int failures = 0;
static int checks   = 0;

#define CHECK(cond, ...)                     \
  do {                                       \
    checks++;                                \
    if (!(cond)) {                           \
      failures++;                            \
      fprintf(stderr, "FAIL %s:%d: ", __FILE__, __LINE__); \
      fprintf(stderr, __VA_ARGS__);          \
      fprintf(stderr, "\n");                 \
    }                                        \
  } while (0)

static uint32_t rng_state = 0x2545F491u;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

static int gcd(int a, int b) {
  while (b != 0) {
    int t = a % b;
    a     = b;
    b     = t;
  }
  return a;
}

/* ==========================================================================
 * Job set-up
 * ========================================================================== */

static void dvbrcs_job(alc_ctx_t *ctx, int n, int mask, int iterations) {
  alc_clear_job(ctx);
  memset(&ctx->desc, 0, sizeof(ctx->desc));
  if (n == 48) {
    alc_prof_dvbrcs(ctx, n, 11, 24, 0, 24);
  } else if (n == 752) {
    alc_prof_dvbrcs(ctx, n, 19, 376, 224, 600);
  } else if (n % 4 == 0) {
    int p0;
    do {
      p0 = (int)(rng() % (uint32_t)n) | 1;
    } while (gcd(p0, n / 4) != 1);
    alc_prof_dvbrcs(ctx, n, p0, 4 * (int)(rng() % 64), 4 * (int)(rng() % 64),
                    4 * (int)(rng() % 64));
  } else {
    int p0;
    do {
      p0 = 1 + (int)(rng() % (uint32_t)(n - 1));
    } while (gcd(p0, n) != 1);
    alc_prof_dvbrcs(ctx, n, p0, n - n / 2, 0, n - n / 2);
  }
  ctx->desc.n          = (uint32_t)n;
  ctx->desc.mask       = (uint32_t)mask;
  ctx->desc.iterations = (uint32_t)iterations;
  ctx->desc.llr_width  = 6;
  ctx->desc.lsb_scale  = 8;
  ctx->desc.replicas   = 1;
  ctx->desc.reenc_mode = ALC_REENC_MOTHER;
}

static void random_info(alc_ctx_t *ctx) {
  int k;
  for (k = 0; k < (int)ctx->desc.n; k++) {
    ctx->info[k] = (uint8_t)(rng() & 3);
  }
}

static void noiseless_chan(alc_ctx_t *ctx, int amplitude) {
  int k;
  int s;
  for (k = 0; k < (int)ctx->desc.n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      int value       = ctx->cw[k][s] ? -amplitude : amplitude;
      ctx->chan[k][s] = (int8_t)(alc_transmitted(ctx, k, s) ? value : 0);
    }
  }
}

/* ==========================================================================
 * Hand-computed values
 * ========================================================================== */

static void test_trellis(void) {
  alc_ctx_t *ctx = alc_new();
  int        s;
  int        row;
  int        s0n;

  alc_prof_dvbrcs(ctx, 48, 11, 24, 0, 24);

  /* transitions worked out from the encoder equations */
  CHECK(alc_next_state(&ctx->prof, 0, 0) == 0, "next(0,0)");
  CHECK(alc_next_state(&ctx->prof, 0, 1) == 7, "next(0,1)");
  CHECK(alc_next_state(&ctx->prof, 0, 2) == 4, "next(0,2)");
  CHECK(alc_next_state(&ctx->prof, 5, 0) == 2, "next(5,0)");
  CHECK(alc_parity(&ctx->prof, 0, 1, ctx->prof.y_taps) == 1, "Y(0,1)");
  CHECK(alc_parity(&ctx->prof, 0, 1, ctx->prof.w_taps) == 1, "W(0,1)");
  CHECK(alc_parity(&ctx->prof, 5, 0, ctx->prof.y_taps) == 1, "Y(5,0)");
  CHECK(alc_parity(&ctx->prof, 5, 0, ctx->prof.w_taps) == 1, "W(5,0)");
  CHECK(alc_parity(&ctx->prof, 2, 0, ctx->prof.y_taps) == 1, "Y(2,0)");
  CHECK(alc_parity(&ctx->prof, 2, 0, ctx->prof.w_taps) == 0, "W(2,0)");

  /* G^7 = I */
  for (s = 0; s < ALC_NUM_STATES; s++) {
    int state = s;
    int step;
    for (step = 0; step < 7; step++) {
      state = alc_next_state(&ctx->prof, state, 0);
    }
    CHECK(state == s, "G^7 state %d", s);
  }

  /* circulation table solves Sc + G^N Sc = S0_N */
  for (row = 1; row < 7; row++) {
    for (s0n = 0; s0n < ALC_NUM_STATES; s0n++) {
      int sc    = (int)ctx->prof.circ[row][s0n];
      int state = sc;
      int step;
      for (step = 0; step < row; step++) {
        state = alc_next_state(&ctx->prof, state, 0);
      }
      CHECK((state ^ sc) == s0n, "circulation row %d entry %d", row, s0n);
    }
  }
  alc_free(ctx);
}

/* Only the two primitive feedback polynomials have circulation rows. A
 * factor 1 + D leaves I + G^N singular at every N, and without s3 in the
 * feedback G has no period. */
static void test_circ_table(void) {
  static const int periods[8] = {0, 0, 0, 0, 3, 7, 7, 4};
  alc_ctx_t       *ctx        = alc_new();
  alc_profile_t    prof;
  uint32_t         valid;
  int              taps;
  int              row;
  int              s0n;

  alc_prof_dvbrcs(ctx, 48, 11, 24, 0, 24);
  prof = ctx->prof;
  valid = alc_circ_table(&prof);
  CHECK(valid == 0x7Eu, "DVB-RCS row valid bits %02x", valid);
  for (row = 0; row < 7; row++) {
    for (s0n = 0; s0n < ALC_NUM_STATES; s0n++) {
      CHECK(prof.circ[row][s0n] == ctx->prof.circ[row][s0n], "DVB-RCS row %d entry %d", row,
            s0n);
    }
  }

  for (taps = 0; taps < 8; taps++) {
    CHECK(alc_fb_period((uint32_t)taps) == periods[taps], "taps %d period %d", taps,
          alc_fb_period((uint32_t)taps));
    memset(&prof, 0, sizeof(prof));
    prof.fb_taps = (uint32_t)taps;
    prof.period  = (uint32_t)periods[taps];
    valid        = alc_circ_table(&prof);
    CHECK(valid == ((taps == 5 || taps == 6) ? 0x7Eu : 0u), "taps %d row valid bits %02x", taps,
          valid);
  }
  alc_free(ctx);
}

static void test_crc(void) {
  alc_ctx_t *ctx = alc_new();
  uint8_t    z[64];
  int        k;
  int        len;

  alc_prof_dvbrcs(ctx, 48, 11, 24, 0, 24);

  /* L = 1 with poly 1 is the parity of init and every bit */
  ctx->prof.crc_len  = 1;
  ctx->prof.crc_poly = 1;
  ctx->prof.crc_init = 1;
  z[0]               = 3;
  z[1]               = 2;
  CHECK(alc_crc_bits(&ctx->prof, z, 2) == 0, "parity of 1,1,1,1,0");
  z[1] = 0;
  CHECK(alc_crc_bits(&ctx->prof, z, 2) == 1, "parity of 1,1,1,0,0");

  /* bits 1,0,0,0 from zero leave x^7 mod (x^4 + x + 1) = x^3 + x + 1 */
  ctx->prof.crc_len  = 4;
  ctx->prof.crc_poly = 0x3;
  ctx->prof.crc_init = 0;
  z[0]               = 2;
  z[1]               = 0;
  CHECK(alc_crc_bits(&ctx->prof, z, 2) == 0xB, "crc4 of 1000 is 1011, got %x",
        alc_crc_bits(&ctx->prof, z, 2));

  /* appending the register, most significant bit first, passes */
  for (len = 8; len <= 32; len += 8) {
    uint32_t reg;
    int      bits = 2 * 48;
    ctx->prof.crc_len  = (uint32_t)len;
    ctx->prof.crc_poly = len == 32 ? 0x04C11DB7u : (len == 16 ? 0x1021u : 0x07u);
    ctx->prof.crc_init = len == 16 ? 0xFFFFu : 0;
    for (k = 0; k < 48; k++) {
      z[k] = (uint8_t)(rng() & 3);
    }
    reg = alc_crc_bits(&ctx->prof, z, 48 - len / 2);
    for (k = 0; k < len; k++) {
      int pos = bits - len + k;
      int bit = (int)((reg >> (len - 1 - k)) & 1u);
      int sh  = (pos % 2 == 0) ? 1 : 0;
      z[pos / 2] = (uint8_t)((z[pos / 2] & ~(1 << sh)) | (bit << sh));
    }
    CHECK(alc_crc_bits(&ctx->prof, z, 48) == 0, "appended crc%d passes", len);
  }
  alc_free(ctx);
}

static void test_derm(void) {
  alc_ctx_t *ctx = alc_new();
  dvbrcs_job(ctx, 48, 1, 1);

  /* couple 0 is transmitted in every stream but W, couple 1 only in A and B */
  ctx->desc.llr_width = 4;
  ctx->desc.replicas  = 2;
  ctx->desc.lsb_scale = 3;
  ctx->rx[0][0][0] = 1;
  ctx->rx[1][0][0] = 2;
  ctx->rx[0][0][1] = 0xF;
  ctx->rx[1][0][1] = 0xE;
  ctx->rx[0][0][2] = 7;
  ctx->rx[1][0][2] = 7;
  ctx->rx[0][0][3] = 7;
  ctx->rx[1][1][2] = 7;
  alc_derm(ctx);
  CHECK(ctx->chan[0][0] == 1, "acc 3 scale 3/8 -> 9/8 -> 1, got %d", ctx->chan[0][0]);
  CHECK(ctx->chan[0][1] == -1, "acc -3 scale 3/8 -> -9/8 -> -1, got %d", ctx->chan[0][1]);
  CHECK(ctx->chan[0][2] == 5, "acc 14 scale 3/8 -> 42/8 -> 5, got %d", ctx->chan[0][2]);
  CHECK(ctx->chan[0][3] == 0, "punctured W1 is zero");
  CHECK(ctx->chan[1][2] == 0, "punctured Y1 of couple 1 is zero");

  ctx->desc.lsb_scale = 4;
  ctx->rx[0][0][0]    = 0xD;
  ctx->rx[1][0][0]    = 0;
  alc_derm(ctx);
  CHECK(ctx->chan[0][0] == -2, "acc -3 scale 4/8 -> -1.5 -> -2, got %d", ctx->chan[0][0]);

  ctx->desc.llr_width = 8;
  ctx->desc.replicas  = 4;
  ctx->desc.lsb_scale = 63;
  ctx->rx[0][0][0] = -128;
  ctx->rx[1][0][0] = -128;
  ctx->rx[2][0][0] = -128;
  ctx->rx[3][0][0] = -128;
  ctx->rx[0][0][1] = 127;
  ctx->rx[1][0][1] = -128;
  ctx->rx[2][0][1] = 127;
  ctx->rx[3][0][1] = -127;
  alc_derm(ctx);
  CHECK(ctx->chan[0][0] == -31, "full-scale replicas saturate");
  CHECK(ctx->chan[0][1] == -8, "opposite replicas -1 * 63/8 -> -8, got %d", ctx->chan[0][1]);
  alc_free(ctx);
}

/* Only A_0 is non-zero and favours A = 1. Every state has one incoming branch
 * per couple value, so all metrics stay flat, every extrinsic is zero and
 * the decisions are 0 except couple 0, where z = 2 wins the tie with z = 3. */
static void test_single_value(void) {
  alc_ctx_t *ctx = alc_new();
  int        h;
  int        k;
  int        l;
  int        ext_nonzero = 0;
  int        dec_wrong   = 0;

  dvbrcs_job(ctx, 48, 0, 3);
  memset(ctx->chan, 0, sizeof(ctx->chan));
  ctx->chan[0][ALC_STREAM_A] = -10;
  CHECK(alc_decode(ctx) == ALC_ST_OK, "single value decode status");
  CHECK(ctx->res.half_iters == 6, "six half-iterations");
  for (h = 1; h <= 6; h++) {
    for (k = 0; k < 48; k++) {
      for (l = 0; l < 3; l++) {
        ext_nonzero += ctx->ext[h - 1][k][l] != 0;
      }
      dec_wrong += ctx->dec[h - 1][k] != (k == 0 ? 2 : 0);
    }
  }
  CHECK(ext_nonzero == 0, "flat metrics give zero extrinsics (%d non-zero)", ext_nonzero);
  CHECK(dec_wrong == 0, "decisions (%d wrong)", dec_wrong);

  /* stable decisions stop after the second half-iteration */
  ctx->desc.es_mode = ALC_ES_STABLE;
  CHECK(alc_decode(ctx) == ALC_ST_OK, "stable stop status");
  CHECK(ctx->res.half_iters == 2, "stable stop at 2, got %d", ctx->res.half_iters);

  /* a CRC that never passes runs to the end */
  ctx->desc.es_mode  = ALC_ES_CRC;
  ctx->prof.crc_len  = 1;
  ctx->prof.crc_poly = 1;
  ctx->prof.crc_init = 0;
  CHECK(alc_decode(ctx) == ALC_ST_NOT_CONVERGED, "odd parity never converges");
  CHECK(ctx->res.half_iters == 6, "not converged runs all, got %d", ctx->res.half_iters);
  CHECK(ctx->res.crc_checked == 1 && ctx->res.crc_pass == 0 && ctx->res.crc_value == 1,
        "record crc fields");
  alc_free(ctx);
}

/* ==========================================================================
 * Validation
 * ========================================================================== */

static int validate_with(alc_ctx_t *ctx, int n, int max_couples) {
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.n = (uint32_t)n;
  return alc_validate(ctx, max_couples);
}

/* T of the specification, counted from the mask bits */
static uint64_t spec_values(const alc_ctx_t *ctx) {
  uint32_t period = ctx->prof.mask_period[ctx->desc.mask];
  uint64_t count  = 0;
  uint32_t k;
  int      s;
  for (k = 0; k < ctx->desc.n; k++) {
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      count += (ctx->prof.mask_bits[ctx->desc.mask][s] >> (k % period)) & 1u;
    }
  }
  return count;
}

/* Each used stream placed to end exactly at 2^40, then one beat higher. */
static void test_stream_ends(alc_ctx_t *ctx, int reenc_mode) {
  const uint64_t top = 1ull << 40;
  uint64_t       values;
  uint64_t       llr_bytes;
  uint64_t       dec_bytes;
  uint64_t       code_bytes;
  int            r;

  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.replicas   = ALC_MAX_REPLICAS;
  ctx->desc.llr_width  = 5;
  ctx->desc.reenc_mode = (uint32_t)reenc_mode;
  values               = spec_values(ctx);
  llr_bytes            = (values * 5 + 127) / 128 * 16;
  dec_bytes            = (2 * 752 + 127) / 128 * 16;
  code_bytes = (reenc_mode == ALC_REENC_MOTHER) ? (6 * 752 + 127) / 128 * 16 :
                                                   (values + 127) / 128 * 16;
  for (r = 0; r < ALC_MAX_REPLICAS; r++) {
    ctx->desc.llr_addr[r] = top - llr_bytes;
  }
  ctx->desc.dec_addr  = top - dec_bytes;
  ctx->desc.code_addr = top - code_bytes;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "mode %d: every stream ends at the top",
        reenc_mode);
  for (r = 0; r < ALC_MAX_REPLICAS; r++) {
    ctx->desc.llr_addr[r] += 16;
    CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ADDRESS, "mode %d: replica %d past the top",
          reenc_mode, r);
    ctx->desc.replicas = (uint32_t)r;
    CHECK(r == 0 || alc_validate(ctx, 2048) == ALC_ST_OK, "mode %d: replica %d unused",
          reenc_mode, r);
    ctx->desc.replicas = ALC_MAX_REPLICAS;
    ctx->desc.llr_addr[r] -= 16;
  }
  ctx->desc.dec_addr += 16;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ADDRESS, "mode %d: decisions past the top",
        reenc_mode);
  ctx->desc.dec_addr -= 16;
  ctx->desc.code_addr += 16;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ADDRESS, "mode %d: codeword past the top",
        reenc_mode);
  ctx->desc.reenc_mode = ALC_REENC_OFF;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "mode %d: codeword unused", reenc_mode);
}

static void test_validation(void) {
  alc_ctx_t *ctx = alc_new();
  int        status;

  CHECK(validate_with(ctx, 752, 2048) == ALC_ST_OK, "N = 752 valid");
  CHECK(validate_with(ctx, 750, 2048) == ALC_ST_BAD_PERMUTATION, "N = 750 with the 752 set");
  CHECK(validate_with(ctx, 47, 2048) == ALC_ST_BAD_LENGTH, "N = 47");
  CHECK(validate_with(ctx, 752, 512) == ALC_ST_BAD_LENGTH, "N above MAX_COUPLES");

  /* invalid circulation row */
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.circ_valid &= ~(1u << (752 % 7));
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_CIRCULATION, "row 3 cleared");
  CHECK(alc_encode(ctx) == -1, "encoder refuses an invalid row");
  dvbrcs_job(ctx, 56, 0, 1);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_CIRCULATION, "N = 56 has no row 0");

  /* each check alone, in table order */
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.enabled = 0;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_PROFILE_DISABLED, "disabled");
  dvbrcs_job(ctx, 752, 6, 6);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MASK, "mask 6");
  dvbrcs_job(ctx, 752, 3, 6);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MASK, "mask period 0");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.mask_period[1] = 33;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MASK, "mask period 33");
  dvbrcs_job(ctx, 752, 1, 0);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ITER, "0 iterations");
  dvbrcs_job(ctx, 752, 1, 17);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ITER, "17 iterations");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.replicas = 5;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_REPLICA, "5 replicas");
  ctx->desc.replicas = 0;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_REPLICA, "0 replicas");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.llr_width = 3;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_LLR_FORMAT, "width 3");
  ctx->desc.llr_width = 9;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_LLR_FORMAT, "width 9");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.reenc_mode = 3;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MODE, "reenc 3");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.es_mode = ALC_ES_EITHER;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MODE, "CRC stop without CRC");
  ctx->desc.es_mode = ALC_ES_STABLE;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "stable stop without CRC");
  ctx->prof.crc_len = 33;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_MODE, "CRC length 33");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.period = 0;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_CODE, "period 0");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.prologue = 65;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_CODE, "prologue 65");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.q[2] = 752;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_PERMUTATION, "Q2 = N");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.p0 = 20;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_PERMUTATION, "gcd(P0, N/4) = 2");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.q[1] = ctx->prof.q[3] + 2;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_PERMUTATION, "residues collide");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->desc.llr_addr[0] = 0x1008;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ADDRESS, "unaligned replica 0");
  ctx->desc.llr_addr[0] = 0;
  ctx->desc.llr_addr[1] = 0x1008;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "unused replica address ignored");
  ctx->desc.code_addr  = 1ull << 40;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_ADDRESS, "code address above 2^40");
  ctx->desc.reenc_mode = ALC_REENC_OFF;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "code address ignored when off");

  /* stream ends at the top of the address space */
  test_stream_ends(ctx, ALC_REENC_MOTHER);
  test_stream_ends(ctx, ALC_REENC_PUNCTURE);

  /* first failing check wins */
  dvbrcs_job(ctx, 750, 6, 0);
  ctx->desc.n = 750;
  status = alc_validate(ctx, 2048);
  CHECK(status == ALC_ST_BAD_MASK, "mask before iterations and permutation, got %x", status);
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.period = 0;
  ctx->prof.q[0]   = 900;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_CODE, "code before permutation");
  dvbrcs_job(ctx, 752, 1, 6);
  ctx->prof.q[0]       = 900;
  ctx->prof.circ_valid = 0;
  ctx->desc.dec_addr   = 3;
  CHECK(alc_validate(ctx, 2048) == ALC_ST_BAD_PERMUTATION, "permutation before circulation");

  /* decode of a rejected job reports the cause and nothing else */
  validate_with(ctx, 750, 2048);
  CHECK(alc_decode(ctx) == ALC_ST_BAD_PERMUTATION, "decode reports cause");
  CHECK(ctx->res.half_iters == 0 && ctx->out_len[0] == 0, "nothing run");
  alc_free(ctx);
}

/* ==========================================================================
 * Noiseless codewords
 * ========================================================================== */

static void check_noiseless(alc_ctx_t *ctx, const char *what) {
  int n      = (int)ctx->desc.n;
  int errors = 0;
  int code_errors = 0;
  int k;
  int s;

  CHECK(alc_encode(ctx) == 0, "%s: encode", what);
  noiseless_chan(ctx, 20);
  CHECK(alc_decode(ctx) == ALC_ST_OK, "%s: status %x", what, ctx->res.status);
  CHECK(ctx->res.bound_errors == 0, "%s: bound errors %d", what, ctx->res.bound_errors);
  for (k = 0; k < n; k++) {
    errors += ctx->dec[1][k] != ctx->info[k];
    for (s = 0; s < ALC_NUM_STREAMS; s++) {
      code_errors += ctx->code[k][s] != ctx->cw[k][s];
    }
  }
  CHECK(errors == 0, "%s: %d couple errors after one iteration", what, errors);
  CHECK(code_errors == 0, "%s: %d re-encoded bits differ", what, code_errors);
  CHECK(ctx->res.enc_end_err == 0, "%s: end state", what);
  CHECK(ctx->res.chan_errors == 0, "%s: channel errors %d", what, ctx->res.chan_errors);
  CHECK(ctx->res.sc1 == ctx->enc_sc[0] && ctx->res.sc2 == ctx->enc_sc[1], "%s: Sc", what);
  CHECK(ctx->res.s0n1 == ctx->enc_s0n[0] && ctx->res.s0n2 == ctx->enc_s0n[1], "%s: S0_N", what);
  CHECK(alc_s0n_linear(ctx, ctx->info) == ctx->enc_s0n[0], "%s: linear S0_N", what);
}

static void test_noiseless(void) {
  alc_ctx_t *ctx = alc_new();
  char       what[64];
  int        trial;
  int        mask;

  for (mask = 0; mask < 3; mask++) {
    dvbrcs_job(ctx, 48, mask, 1);
    random_info(ctx);
    snprintf(what, sizeof(what), "N = 48 mask %d", mask);
    check_noiseless(ctx, what);

    dvbrcs_job(ctx, 752, mask, 1);
    ctx->prof.window = 64;
    random_info(ctx);
    snprintf(what, sizeof(what), "N = 752 W = 64 mask %d", mask);
    check_noiseless(ctx, what);
  }

  /* no prologue and N below W */
  dvbrcs_job(ctx, 48, 0, 1);
  ctx->prof.prologue = 0;
  ctx->prof.window   = 64;
  random_info(ctx);
  check_noiseless(ctx, "N = 48 Lp = 0 W = 64");

  for (trial = 0; trial < 6; trial++) {
    int n;
    do {
      n = 48 + (int)(rng() % (2048 - 48 + 1));
    } while (n % 7 == 0);
    dvbrcs_job(ctx, n, 0, 1);
    ctx->prof.prologue = rng() % 65;
    ctx->prof.window   = (rng() & 1) ? 64 : 32;
    CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "random N = %d valid", n);
    random_info(ctx);
    snprintf(what, sizeof(what), "N = %d Lp = %u W = %u", n, ctx->prof.prologue,
             ctx->prof.window);
    check_noiseless(ctx, what);
  }
  alc_free(ctx);
}

/* The information carries its own CRC, so CRC early stop ends the job at
 * the first half-iteration. */
static void test_crc_stop(void) {
  alc_ctx_t *ctx = alc_new();
  uint32_t   reg;
  int        n   = 752;
  int        len = 16;
  int        k;

  dvbrcs_job(ctx, n, 1, 4);
  ctx->prof.crc_len  = (uint32_t)len;
  ctx->prof.crc_poly = 0x1021;
  ctx->prof.crc_init = 0xFFFF;
  ctx->desc.es_mode  = ALC_ES_EITHER;
  random_info(ctx);
  reg = alc_crc_bits(&ctx->prof, ctx->info, n - len / 2);
  for (k = 0; k < len / 2; k++) {
    int hi = (int)((reg >> (len - 1 - 2 * k)) & 1u);
    int lo = (int)((reg >> (len - 2 - 2 * k)) & 1u);
    ctx->info[n - len / 2 + k] = (uint8_t)((hi << 1) | lo);
  }
  CHECK(alc_encode(ctx) == 0, "crc stop: encode");
  noiseless_chan(ctx, 20);
  CHECK(alc_decode(ctx) == ALC_ST_OK, "crc stop: status");
  CHECK(ctx->res.half_iters == 1, "crc stop at 1, got %d", ctx->res.half_iters);
  CHECK(ctx->res.crc_checked && ctx->res.crc_pass && ctx->res.crc_value == 0, "crc fields");
  CHECK(ctx->res.last_dec2 == 0, "stopped after decoder 1");
  CHECK(memcmp(ctx->dec[0], ctx->info, (size_t)n) == 0, "decisions of h = 1");
  alc_free(ctx);
}

/* ==========================================================================
 * Streams and output images
 * ========================================================================== */

static void test_streams(void) {
  alc_ctx_t *ctx = alc_new();
  static uint8_t bytes[ALC_STREAM_MAX_BYTES];
  int        width;
  int        mask;

  for (mask = 0; mask < 3; mask++) {
    for (width = 4; width <= 8; width++) {
      int total;
      int count  = 0;
      int errors = 0;
      int k;
      int s;
      dvbrcs_job(ctx, 752, mask, 1);
      ctx->desc.llr_width = (uint32_t)width;
      for (k = 0; k < 752; k++) {
        for (s = 0; s < ALC_NUM_STREAMS; s++) {
          int value        = (int)(rng() % (1u << width)) - (1 << (width - 1));
          ctx->rx[0][k][s] = (int16_t)value;
          count += alc_transmitted(ctx, k, s);
        }
      }
      total = alc_stream_pack(ctx, 0, bytes, sizeof(bytes));
      CHECK(total == ((count * width + 127) / 128) * 16, "stream bytes mask %d width %d", mask,
            width);
      memcpy(ctx->rx[1], ctx->rx[0], sizeof(ctx->rx[0]));
      alc_stream_unpack(ctx, 0, bytes, sizeof(bytes));
      for (k = 0; k < 752; k++) {
        for (s = 0; s < ALC_NUM_STREAMS; s++) {
          if (alc_transmitted(ctx, k, s)) {
            errors += ctx->rx[0][k][s] != ctx->rx[1][k][s];
          }
        }
      }
      CHECK(errors == 0, "stream round trip mask %d width %d", mask, width);
    }
  }

  /* first couple of a rate-4/5 stream at width 5: A, B, Y1, Y2 */
  dvbrcs_job(ctx, 48, 1, 1);
  ctx->desc.llr_width = 5;
  memset(ctx->rx, 0, sizeof(ctx->rx));
  ctx->rx[0][0][0] = -1;
  ctx->rx[0][0][1] = 2;
  ctx->rx[0][0][2] = 5;
  ctx->rx[0][0][4] = -16;
  alc_stream_pack(ctx, 0, bytes, sizeof(bytes));
  CHECK(bytes[0] == 0x5F && bytes[1] == 0x14 && bytes[2] == 0x08, "packed %02x %02x %02x",
        bytes[0], bytes[1], bytes[2]);
  alc_free(ctx);
}

static void test_outputs(void) {
  alc_ctx_t *ctx = alc_new();
  int        k;
  int        errors = 0;

  dvbrcs_job(ctx, 100, 1, 2);
  ctx->prof.p0         = 7;
  ctx->desc.reenc_mode = ALC_REENC_PUNCTURE;
  random_info(ctx);
  CHECK(alc_validate(ctx, 2048) == ALC_ST_OK, "N = 100 profile");
  CHECK(alc_encode(ctx) == 0, "N = 100 encode");
  noiseless_chan(ctx, 9);
  alc_decode(ctx);
  CHECK(ctx->out_len[0] == 32, "decision bytes %d", ctx->out_len[0]);
  for (k = 0; k < 100; k++) {
    int a = (ctx->out[0][(2 * k) / 8] >> ((2 * k) % 8)) & 1;
    int b = (ctx->out[0][(2 * k + 1) / 8] >> ((2 * k + 1) % 8)) & 1;
    errors += ((a << 1) | b) != ctx->info[k];
  }
  CHECK(errors == 0, "decision image");
  CHECK(ctx->out[0][25] == 0 && ctx->out[0][31] == 0, "decision padding");

  /* 100 A, 100 B, 25 Y1, 25 Y2 bits */
  CHECK(ctx->out_len[1] == 32, "punctured code bytes %d", ctx->out_len[1]);
  CHECK((ctx->out[1][0] & 0xF) ==
            (uint8_t)(ctx->cw[0][0] | (ctx->cw[0][1] << 1) | (ctx->cw[0][2] << 2) |
                      (ctx->cw[0][4] << 3)),
        "first punctured couple");
  ctx->desc.reenc_mode = ALC_REENC_MOTHER;
  alc_decode(ctx);
  CHECK(ctx->out_len[1] == 80, "mother code bytes %d", ctx->out_len[1]);
  ctx->desc.reenc_mode = ALC_REENC_OFF;
  alc_decode(ctx);
  CHECK(ctx->out_len[1] == 0 && ctx->res.sc1 == 0 && ctx->res.chan_errors == 0, "reenc off");

  /* one flipped received sign counts one channel error */
  ctx->desc.reenc_mode = ALC_REENC_MOTHER;
  ctx->chan[3][ALC_STREAM_A] = (int8_t)(-ctx->chan[3][ALC_STREAM_A]);
  alc_decode(ctx);
  CHECK(ctx->res.chan_errors == 1, "channel errors %d", ctx->res.chan_errors);
  alc_free(ctx);
}

/* ==========================================================================
 * Noisy frames: the metric bound and the carry-over
 * ========================================================================== */

static void test_noisy(void) {
  alc_ctx_t *ctx = alc_new();
  int        frame;
  int        bound = 0;
  int        fixed = 0;

  for (frame = 0; frame < 20; frame++) {
    int n = frame % 2 ? 48 : 752;
    int k;
    int s;
    dvbrcs_job(ctx, n, frame % 3, 8);
    ctx->prof.window = frame % 4 < 2 ? 32 : 64;
    random_info(ctx);
    alc_encode(ctx);
    for (k = 0; k < n; k++) {
      for (s = 0; s < ALC_NUM_STREAMS; s++) {
        int value = (ctx->cw[k][s] ? -8 : 8) + (int)(rng() % 25) - 12;
        if (frame >= 16) {
          value = (int)(rng() % 63) - 31;
        }
        ctx->chan[k][s] = (int8_t)(alc_transmitted(ctx, k, s) ? value : 0);
      }
    }
    alc_decode(ctx);
    bound += ctx->res.bound_errors;
    fixed += ctx->res.status == ALC_ST_OK;
  }
  CHECK(bound == 0, "metric bound violated %d times", bound);
  CHECK(fixed == 20, "noisy frames status");
  alc_free(ctx);
}

/* ==========================================================================
 * Main
 * ========================================================================== */

int main(void) {
  test_trellis();
  test_circ_table();
  test_crc();
  test_derm();
  test_single_value();
  test_validation();
  test_noiseless();
  test_crc_stop();
  test_streams();
  test_outputs();
  test_noisy();
  if (failures != 0) {
    printf("FAIL alc_model_test: %d of %d checks failed\n", failures, checks);
    return 1;
  }
  printf("PASS alc_model_test: %d checks\n", checks);
  return 0;
}
