/* ============================================================================
 * alc_dpi.c : DPI-C wrappers of the bit-true model
 * ============================================================================ */

#include "alc_model.h"

#include <stdio.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Context
 * ========================================================================== */

static alc_ctx_t *ctx_of(void *handle) { return (alc_ctx_t *)handle; }

void *alc_dpi_new(void) { return alc_new(); }

void alc_dpi_free(void *handle) { alc_free(ctx_of(handle)); }

/* ==========================================================================
 * Profile, descriptor and channel values
 * ========================================================================== */

void alc_dpi_prof_set(void *handle, const char *field, int index, int value) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (alc_prof_set(ctx, field, index, (int64_t)(uint32_t)value) != 0) {
    fprintf(stderr, "alc_dpi_prof_set: bad field %s[%d]\n", field, index);
  }
}

void alc_dpi_desc_set(void *handle, const char *field, int value) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (alc_desc_set(ctx, field, (int64_t)(uint32_t)value) != 0) {
    fprintf(stderr, "alc_dpi_desc_set: bad field %s\n", field);
  }
}

void alc_dpi_chan_set(void *handle, int k, int stream, int value) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (k < 0 || k >= ALC_ABS_MAX_COUPLES || stream < 0 || stream >= ALC_NUM_STREAMS) {
    return;
  }
  ctx->chan[k][stream] = (int8_t)(value > ALC_CHAN_MAX ? ALC_CHAN_MAX
                                                       : (value < -ALC_CHAN_MAX ? -ALC_CHAN_MAX
                                                                                : value));
}

/* ==========================================================================
 * Circulation table of a tap set
 * ========================================================================== */

int alc_dpi_fb_period(int fb_taps) { return alc_fb_period((uint32_t)fb_taps); }

/* Entry s of the row in bits 3s+2:3s, or -1 when the row is not valid. */
int alc_dpi_circ_row(int fb_taps, int period, int row) {
  alc_profile_t prof;
  int           packed = 0;
  int           state;
  memset(&prof, 0, sizeof(prof));
  prof.fb_taps = (uint32_t)fb_taps & 0x7u;
  prof.period  = (uint32_t)period;
  if (row < 0 || row >= ALC_MAX_PERIOD || ((alc_circ_table(&prof) >> row) & 1u) == 0) {
    return -1;
  }
  for (state = 0; state < ALC_NUM_STATES; state++) {
    packed |= (int)(prof.circ[row][state] << (3 * state));
  }
  return packed;
}

/* ==========================================================================
 * Job
 * ========================================================================== */

int alc_dpi_validate(void *handle, int max_couples) {
  return alc_validate(ctx_of(handle), max_couples);
}

int alc_dpi_decode(void *handle) { return alc_decode(ctx_of(handle)); }

int alc_dpi_ext(void *handle, int half_iter, int addr, int llr) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (half_iter < 1 || half_iter > ALC_MAX_HALF || addr < 0 || addr >= ALC_ABS_MAX_COUPLES ||
      llr < 0 || llr > 2) {
    return 0;
  }
  return ctx->ext[half_iter - 1][addr][llr];
}

int alc_dpi_dec(void *handle, int half_iter, int k) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (half_iter < 1 || half_iter > ALC_MAX_HALF || k < 0 || k >= ALC_ABS_MAX_COUPLES) {
    return 0;
  }
  return ctx->dec[half_iter - 1][k];
}

int alc_dpi_result(void *handle, const char *field) {
  int64_t value;
  if (alc_result_get(ctx_of(handle), field, &value) != 0) {
    fprintf(stderr, "alc_dpi_result: bad field %s\n", field);
  }
  return (int)(uint32_t)value;
}

int alc_dpi_code(void *handle, int k, int stream) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (k < 0 || k >= ALC_ABS_MAX_COUPLES || stream < 0 || stream >= ALC_NUM_STREAMS) {
    return 0;
  }
  return ctx->code[k][stream];
}

/* ==========================================================================
 * Stimulus helpers
 * ========================================================================== */

void alc_dpi_info_set(void *handle, int k, int z) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (k >= 0 && k < ALC_ABS_MAX_COUPLES) {
    ctx->info[k] = (uint8_t)(z & 3);
  }
}

int alc_dpi_encode(void *handle) { return alc_encode(ctx_of(handle)) == 0 ? 0 : -1; }

int alc_dpi_cw(void *handle, int k, int stream) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (k < 0 || k >= ALC_ABS_MAX_COUPLES || stream < 0 || stream >= ALC_NUM_STREAMS) {
    return 0;
  }
  return ctx->cw[k][stream];
}

void alc_dpi_llr_set(void *handle, int replica, int k, int stream, int value) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (replica < 0 || replica >= ALC_MAX_REPLICAS || k < 0 || k >= ALC_ABS_MAX_COUPLES ||
      stream < 0 || stream >= ALC_NUM_STREAMS) {
    return;
  }
  ctx->rx[replica][k][stream] = (int16_t)value;
  ctx->stream_len[replica]    = -1;
}

int alc_dpi_stream_bytes(void *handle) { return alc_stream_bytes(ctx_of(handle)); }

int alc_dpi_stream_byte(void *handle, int replica, int index) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (replica < 0 || replica >= ALC_MAX_REPLICAS) {
    return 0;
  }
  if (ctx->stream_len[replica] < 0) {
    ctx->stream_len[replica] =
        alc_stream_pack(ctx, replica, ctx->stream[replica], ALC_STREAM_MAX_BYTES);
  }
  if (index < 0 || index >= ctx->stream_len[replica]) {
    return 0;
  }
  return ctx->stream[replica][index];
}

void alc_dpi_derm(void *handle) { alc_derm(ctx_of(handle)); }

int alc_dpi_out_bytes(void *handle, int which) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (which < 0 || which > 1) {
    return 0;
  }
  return ctx->out_len[which];
}

int alc_dpi_out_byte(void *handle, int which, int index) {
  alc_ctx_t *ctx = ctx_of(handle);
  if (which < 0 || which > 1 || index < 0 || index >= ctx->out_len[which]) {
    return 0;
  }
  return ctx->out[which][index];
}

#ifdef __cplusplus
}
#endif
