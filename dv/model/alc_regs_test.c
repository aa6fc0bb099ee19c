/* ============================================================================
 * alc_regs_test.c : header values for the register header check
 * ============================================================================ */

#include <stddef.h>
#include <stdio.h>

#include "alc_regs.h"

#define NUM_Q        4
#define CIRC_ROWS    7
#define SCALE_WORDS  4
#define NUM_MASKS    6

/* ============================================================================
 * Output lines
 * ============================================================================ */

static void put(const char *name, unsigned long value) {
  printf("%s 0x%08lx\n", name, value);
}

static void put_indexed(const char *name, int index, unsigned long value) {
  printf("%s(%d) 0x%08lx\n", name, index, value);
}

static void put_field(const char *name, size_t word, unsigned long shift, unsigned long mask) {
  printf("%s_WORD 0x%08lx\n", name, (unsigned long)word);
  printf("%s_SHIFT 0x%08lx\n", name, shift);
  printf("%s_MASK 0x%08lx\n", name, mask);
}

static void put_flag(const char *name, size_t word, unsigned long mask) {
  printf("%s_WORD 0x%08lx\n", name, (unsigned long)word);
  printf("%s 0x%08lx\n", name, mask);
}

static void put_member(const char *name, size_t offset, size_t size) {
  printf("offsetof(%s) 0x%08lx\n", name, (unsigned long)offset);
  printf("sizeof(%s) 0x%08lx\n", name, (unsigned long)size);
}

#define VALUE(name)                put(#name, (unsigned long)(name))
#define FIELD(type, word, name)    put_field(#name, offsetof(struct type, word) / 4, \
                                             (unsigned long)name##_SHIFT, \
                                             (unsigned long)name##_MASK)
#define FLAG(type, word, name)     put_flag(#name, offsetof(struct type, word) / 4, \
                                            (unsigned long)(name))
#define MEMBER(type, member)       put_member(#type "." #member, offsetof(struct type, member), \
                                              sizeof(((struct type *)0)->member))

/* ============================================================================
 * Header values
 * ============================================================================ */

int main(void) {
  int i;

  /* global registers */
  VALUE(ALC_ID);
  VALUE(ALC_CONFIG);
  VALUE(ALC_CTRL);
  VALUE(ALC_STATUS);
  VALUE(ALC_IRQ_ENABLE);
  VALUE(ALC_IRQ_STATUS);
  VALUE(ALC_ERR_STATUS);
  VALUE(ALC_ERR_INFO);
  VALUE(ALC_ERR_TAG);
  VALUE(ALC_WDOG_LIMIT);
  VALUE(ALC_CWERR_SLOT);
  VALUE(ALC_CWERR_TAG);
  VALUE(ALC_CORE_BUSY);
  VALUE(ALC_ID_VALUE);

  /* rings */
  VALUE(ALC_NUM_RINGS);
  for (i = 0; i < ALC_NUM_RINGS; i++) put_indexed("ALC_RING", i, ALC_RING(i));
  VALUE(ALC_CRING);
  VALUE(ALC_RING_BASE_LO);
  VALUE(ALC_RING_BASE_HI);
  VALUE(ALC_RING_SIZE);
  VALUE(ALC_RING_PROD);
  VALUE(ALC_RING_CONS);
  VALUE(ALC_RING_CTRL);
  VALUE(ALC_RING_STATUS);

  /* profiles */
  VALUE(ALC_NUM_PROFILES);
  for (i = 0; i < ALC_NUM_PROFILES; i++) put_indexed("ALC_PROFILE", i, ALC_PROFILE(i));
  VALUE(ALC_PROF_CTRL);
  VALUE(ALC_PROF_STATUS);
  VALUE(ALC_PROF_CODE);
  VALUE(ALC_PROF_P0);
  for (i = 0; i < NUM_Q; i++) put_indexed("ALC_PROF_Q", i, ALC_PROF_Q(i));
  VALUE(ALC_PROF_CRC_POLY);
  VALUE(ALC_PROF_CRC_INIT);
  VALUE(ALC_PROF_CRC_LEN);
  VALUE(ALC_PROF_CIRC_VALID);
  for (i = 0; i < CIRC_ROWS; i++) put_indexed("ALC_PROF_CIRC_ROW", i, ALC_PROF_CIRC_ROW(i));
  for (i = 0; i < SCALE_WORDS; i++) put_indexed("ALC_PROF_SCALE", i, ALC_PROF_SCALE(i));
  for (i = 0; i < NUM_MASKS; i++) {
    put_indexed("ALC_PROF_MASK_PERIOD", i, ALC_PROF_MASK_PERIOD(i));
  }
  put("ALC_PROF_TABLE_END", ALC_PROF_MASK_PERIOD(NUM_MASKS));

  /* status codes and modes */
  VALUE(ALC_ST_OK);
  VALUE(ALC_ST_NOT_CONVERGED);
  VALUE(ALC_ST_BAD_LENGTH);
  VALUE(ALC_ST_PROFILE_DISABLED);
  VALUE(ALC_ST_BAD_MASK);
  VALUE(ALC_ST_BAD_ITER);
  VALUE(ALC_ST_BAD_REPLICA);
  VALUE(ALC_ST_BAD_LLR_FORMAT);
  VALUE(ALC_ST_BAD_MODE);
  VALUE(ALC_ST_BAD_CODE);
  VALUE(ALC_ST_BAD_PERMUTATION);
  VALUE(ALC_ST_BAD_CIRCULATION);
  VALUE(ALC_ST_BAD_ADDRESS);
  VALUE(ALC_ST_DESC_READ_ERR);
  VALUE(ALC_ST_LLR_READ_ERR);
  VALUE(ALC_ST_WRITE_ERR);
  VALUE(ALC_ST_TIMEOUT);
  VALUE(ALC_ST_ABORTED);
  VALUE(ALC_ES_OFF);
  VALUE(ALC_ES_STABLE);
  VALUE(ALC_ES_CRC);
  VALUE(ALC_ES_EITHER);
  VALUE(ALC_REENC_OFF);
  VALUE(ALC_REENC_MOTHER);
  VALUE(ALC_REENC_PUNCTURE);
  VALUE(ALC_STREAM_A);
  VALUE(ALC_STREAM_B);
  VALUE(ALC_STREAM_Y1);
  VALUE(ALC_STREAM_W1);
  VALUE(ALC_STREAM_Y2);
  VALUE(ALC_STREAM_W2);

  /* descriptor */
  VALUE(ALC_DESC_BYTES);
  put("sizeof(alc_desc)", sizeof(struct alc_desc));
  FIELD(alc_desc, word0, ALC_DESC_N);
  FIELD(alc_desc, word0, ALC_DESC_PROFILE);
  FIELD(alc_desc, word0, ALC_DESC_MASK);
  FIELD(alc_desc, word0, ALC_DESC_ITERATIONS);
  FIELD(alc_desc, word0, ALC_DESC_ES_MODE);
  FIELD(alc_desc, word1, ALC_DESC_LLR_WIDTH);
  FIELD(alc_desc, word1, ALC_DESC_LSB_SCALE);
  FIELD(alc_desc, word1, ALC_DESC_REPLICAS);
  FIELD(alc_desc, word1, ALC_DESC_REENC_MODE);
  MEMBER(alc_desc, tag);
  MEMBER(alc_desc, llr_addr);
  MEMBER(alc_desc, dec_addr);
  MEMBER(alc_desc, code_addr);

  /* completion record */
  VALUE(ALC_RECORD_BYTES);
  put("sizeof(alc_record)", sizeof(struct alc_record));
  FIELD(alc_record, word1, ALC_REC_STATUS);
  FIELD(alc_record, word1, ALC_REC_RING);
  FIELD(alc_record, word1, ALC_REC_SLOT);
  FIELD(alc_record, word2, ALC_REC_HALF_ITERS);
  FLAG(alc_record, word2, ALC_REC_CRC_PASS);
  FLAG(alc_record, word2, ALC_REC_ENC_END_ERR);
  FLAG(alc_record, word2, ALC_REC_CRC_CHECKED);
  FIELD(alc_record, word2, ALC_REC_CHAN_ERRORS);
  MEMBER(alc_record, tag);
  MEMBER(alc_record, crc_value);
  return 0;
}
