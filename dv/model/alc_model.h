/* ============================================================================
 * alc_model.h : bit-true decoder model, plain C interface
 * ============================================================================ */

#ifndef ALC_MODEL_H
#define ALC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Limits
 * ========================================================================== */

#define ALC_MIN_COUPLES     48
#define ALC_ABS_MAX_COUPLES 2048
#define ALC_NUM_STATES      8
#define ALC_NUM_STREAMS     6
#define ALC_NUM_MASKS       6
#define ALC_MASK_LEN        32
#define ALC_MAX_ITER        16
#define ALC_MAX_HALF        (2 * ALC_MAX_ITER)
#define ALC_MAX_REPLICAS    4
#define ALC_MAX_PROLOGUE    64
#define ALC_MAX_WINDOWS     64
#define ALC_MAX_PERIOD      7
#define ALC_NUM_SCALES      16
#define ALC_CHAN_MAX        31
#define ALC_LLR_MAX         127
#define ALC_APR_CLIP        (-217)
#define ALC_METRIC_MOD      2048
#define ALC_METRIC_HALF     1024
#define ALC_BEAT_BYTES      16
#define ALC_OUT_MAX_BYTES   (ALC_ABS_MAX_COUPLES * ALC_NUM_STREAMS / 8 + ALC_BEAT_BYTES)
#define ALC_STREAM_MAX_BYTES (ALC_ABS_MAX_COUPLES * ALC_NUM_STREAMS + ALC_BEAT_BYTES)

/* ==========================================================================
 * Codes
 * ========================================================================== */

enum alc_status {
  ALC_ST_OK               = 0x00,
  ALC_ST_NOT_CONVERGED    = 0x01,
  ALC_ST_BAD_LENGTH       = 0x10,
  ALC_ST_PROFILE_DISABLED = 0x11,
  ALC_ST_BAD_MASK         = 0x12,
  ALC_ST_BAD_ITER         = 0x13,
  ALC_ST_BAD_REPLICA      = 0x14,
  ALC_ST_BAD_LLR_FORMAT   = 0x15,
  ALC_ST_BAD_MODE         = 0x16,
  ALC_ST_BAD_CODE         = 0x17,
  ALC_ST_BAD_PERMUTATION  = 0x18,
  ALC_ST_BAD_CIRCULATION  = 0x19,
  ALC_ST_BAD_ADDRESS      = 0x1A
};

enum alc_es_mode {
  ALC_ES_OFF    = 0,
  ALC_ES_STABLE = 1,
  ALC_ES_CRC    = 2,
  ALC_ES_EITHER = 3
};

enum alc_reenc_mode {
  ALC_REENC_OFF      = 0,
  ALC_REENC_MOTHER   = 1,
  ALC_REENC_PUNCTURE = 2,
  ALC_REENC_RSVD     = 3
};

enum alc_stream {
  ALC_STREAM_A  = 0,
  ALC_STREAM_B  = 1,
  ALC_STREAM_Y1 = 2,
  ALC_STREAM_W1 = 3,
  ALC_STREAM_Y2 = 4,
  ALC_STREAM_W2 = 5
};

/* ==========================================================================
 * Profile, descriptor and record
 * ========================================================================== */

typedef struct {
  uint32_t enabled;
  uint32_t fb_taps;
  uint32_t y_taps;
  uint32_t w_taps;
  uint32_t period;
  uint32_t swap_en;
  uint32_t window;
  uint32_t prologue;
  uint32_t p0;
  uint32_t q[4];
  uint32_t scale[ALC_NUM_SCALES];
  uint32_t mask_period[ALC_NUM_MASKS];
  uint32_t mask_bits[ALC_NUM_MASKS][ALC_NUM_STREAMS];
  uint32_t circ[8][ALC_NUM_STATES];
  uint32_t circ_valid;
  uint32_t crc_poly;
  uint32_t crc_init;
  uint32_t crc_len;
} alc_profile_t;

typedef struct {
  uint32_t n;
  uint32_t profile;
  uint32_t mask;
  uint32_t iterations;
  uint32_t es_mode;
  uint32_t llr_width;
  uint32_t lsb_scale;
  uint32_t replicas;
  uint32_t reenc_mode;
  uint32_t tag;
  uint64_t llr_addr[ALC_MAX_REPLICAS];
  uint64_t dec_addr;
  uint64_t code_addr;
} alc_desc_t;

typedef struct {
  int      status;
  int      half_iters;
  int      crc_checked;
  int      crc_pass;
  uint32_t crc_value;
  int      enc_end_err;
  int      chan_errors;
  int      s0n1;
  int      s0n2;
  int      sc1;
  int      sc2;
  int      last_dec2;
  int      bound_errors;
} alc_result_t;

/* ==========================================================================
 * Job context
 * ========================================================================== */

typedef struct alc_ctx alc_ctx_t;

struct alc_ctx {
  alc_profile_t prof;
  alc_desc_t    desc;
  alc_result_t  res;
  int           max_couples;
  int           addr_width;
  int           check_bound;

  /* stimulus */
  uint8_t info[ALC_ABS_MAX_COUPLES];
  uint8_t cw[ALC_ABS_MAX_COUPLES][ALC_NUM_STREAMS];
  int     enc_s0n[2];
  int     enc_sc[2];
  int16_t rx[ALC_MAX_REPLICAS][ALC_ABS_MAX_COUPLES][ALC_NUM_STREAMS];

  /* internal channel values, Y2 and W2 at interleaved index */
  int8_t chan[ALC_ABS_MAX_COUPLES][ALC_NUM_STREAMS];

  /* results of every half-iteration, extrinsics at RAM address */
  int8_t  ext[ALC_MAX_HALF][ALC_ABS_MAX_COUPLES][3];
  uint8_t dec[ALC_MAX_HALF][ALC_ABS_MAX_COUPLES];
  int     half_run;

  /* re-encoder and output images */
  uint8_t code[ALC_ABS_MAX_COUPLES][ALC_NUM_STREAMS];
  uint8_t out[2][ALC_OUT_MAX_BYTES];
  int     out_len[2];

  /* packed LLR streams, rebuilt after any change */
  uint8_t stream[ALC_MAX_REPLICAS][ALC_STREAM_MAX_BYTES];
  int     stream_len[ALC_MAX_REPLICAS];
};

/* ==========================================================================
 * Context and fields
 * ========================================================================== */

alc_ctx_t *alc_new(void);
void       alc_free(alc_ctx_t *ctx);
void       alc_clear_job(alc_ctx_t *ctx);

/* Beyond the DPI field names, alc_desc_set takes llr_addr0 to llr_addr3,
 * dec_addr and code_addr (bits 63:32 with the suffix _hi) and addr_width
 * (default 40), and alc_result_get returns last_dec2 and bound_errors.
 * Each returns -1 for an unknown name. */
int alc_prof_set(alc_ctx_t *ctx, const char *field, int index, int64_t value);
int alc_desc_set(alc_ctx_t *ctx, const char *field, int64_t value);
int alc_result_get(const alc_ctx_t *ctx, const char *field, int64_t *value);

void alc_prof_dvbrcs(alc_ctx_t *ctx, int n, int p0, int p1, int p2, int p3);

/* ==========================================================================
 * Code helpers
 * ========================================================================== */

int alc_next_state(const alc_profile_t *prof, int state, int z);
int alc_parity(const alc_profile_t *prof, int state, int z, uint32_t taps);
int alc_perm_addr(const alc_profile_t *prof, int n, int j);
int alc_perm_swap(const alc_profile_t *prof, int j);
int alc_transmitted(const alc_ctx_t *ctx, int k, int stream);
uint32_t alc_crc_bits(const alc_profile_t *prof, const uint8_t *z, int n);
void     alc_interleave(const alc_ctx_t *ctx, const uint8_t *natural, uint8_t *interleaved);
int      alc_circ_state(const alc_ctx_t *ctx, int s0n);
int      alc_circ_row_valid(const alc_ctx_t *ctx);
int      alc_s0n_linear(const alc_ctx_t *ctx, const uint8_t *couples);

/* Smallest period p with G^p = I (0 when G has none), and the circulation
 * table of the profile's taps and period, returning the row valid bits. */
int      alc_fb_period(uint32_t fb_taps);
uint32_t alc_circ_table(alc_profile_t *prof);

/* ==========================================================================
 * Job steps
 * ========================================================================== */

int  alc_validate(alc_ctx_t *ctx, int max_couples);
int  alc_encode(alc_ctx_t *ctx);
int  alc_stream_bytes(const alc_ctx_t *ctx);
int  alc_stream_pack(const alc_ctx_t *ctx, int replica, uint8_t *bytes, int size);
int  alc_stream_unpack(alc_ctx_t *ctx, int replica, const uint8_t *bytes, int size);
void alc_derm(alc_ctx_t *ctx);
int  alc_decode(alc_ctx_t *ctx);
void alc_reencode(alc_ctx_t *ctx);
void alc_build_outputs(alc_ctx_t *ctx);

/* ==========================================================================
 * Array access for scripting
 * ========================================================================== */

void alc_set_info(alc_ctx_t *ctx, const uint8_t *z, int n);
void alc_get_cw(const alc_ctx_t *ctx, uint8_t *bits, int n);
void alc_set_chan(alc_ctx_t *ctx, const int8_t *values, int n);
void alc_set_rx(alc_ctx_t *ctx, int replica, const int16_t *values, int n);
void alc_get_chan(const alc_ctx_t *ctx, int8_t *values, int n);
void alc_get_dec(const alc_ctx_t *ctx, int half_iter, uint8_t *z, int n);
void alc_get_ext(const alc_ctx_t *ctx, int half_iter, int8_t *llr, int n);
void alc_get_code(const alc_ctx_t *ctx, uint8_t *bits, int n);
int  alc_get_out(const alc_ctx_t *ctx, int which, uint8_t *bytes, int size);
void alc_set_check_bound(alc_ctx_t *ctx, int enable);

#ifdef __cplusplus
}
#endif

#endif
