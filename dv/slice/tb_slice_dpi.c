/* ============================================================================
 * tb_slice_dpi.c : model accessors for the slice testbenches
 * ============================================================================ */

#include <string.h>

#include "alc_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static alc_ctx_t *ctx_of(void *handle) { return (alc_ctx_t *)handle; }

int tb_chan_get(void *handle, int k, int stream) {
  return ctx_of(handle)->chan[k][stream];
}

void tb_prof_dvbrcs(void *handle, int n, int p0, int p1, int p2, int p3) {
  alc_prof_dvbrcs(ctx_of(handle), n, p0, p1, p2, p3);
}

int tb_prof_get(void *handle, const char *field, int index) {
  const alc_profile_t *prof = &ctx_of(handle)->prof;
  if (strcmp(field, "fb_taps") == 0) return (int)prof->fb_taps;
  if (strcmp(field, "y_taps") == 0) return (int)prof->y_taps;
  if (strcmp(field, "w_taps") == 0) return (int)prof->w_taps;
  if (strcmp(field, "period") == 0) return (int)prof->period;
  if (strcmp(field, "swap_en") == 0) return (int)prof->swap_en;
  if (strcmp(field, "window") == 0) return (int)prof->window;
  if (strcmp(field, "prologue") == 0) return (int)prof->prologue;
  if (strcmp(field, "p0") == 0) return (int)prof->p0;
  if (strcmp(field, "q") == 0) return (int)prof->q[index & 3];
  if (strcmp(field, "scale") == 0) return (int)prof->scale[index & 15];
  if (strcmp(field, "mask_period") == 0) return (int)prof->mask_period[index % 6];
  if (strcmp(field, "mask_bits") == 0) return (int)prof->mask_bits[(index / 6) % 6][index % 6];
  if (strcmp(field, "circ") == 0) return (int)prof->circ[(index / 8) & 7][index & 7];
  if (strcmp(field, "crc_poly") == 0) return (int)prof->crc_poly;
  if (strcmp(field, "crc_init") == 0) return (int)prof->crc_init;
  if (strcmp(field, "crc_len") == 0) return (int)prof->crc_len;
  return 0;
}

int tb_perm_addr(void *handle, int j) {
  alc_ctx_t *ctx = ctx_of(handle);
  return alc_perm_addr(&ctx->prof, (int)ctx->desc.n, j);
}

int tb_perm_swap(void *handle, int j) {
  return alc_perm_swap(&ctx_of(handle)->prof, j);
}

int tb_transmitted(void *handle, int k, int stream) {
  return alc_transmitted(ctx_of(handle), k, stream);
}

#ifdef __cplusplus
}
#endif
