/* ============================================================================
 * alc_regs.h : Allalin-CTC registers, descriptor and record
 * ============================================================================ */

#ifndef ALC_REGS_H
#define ALC_REGS_H

#include <stdint.h>

/* ============================================================================
 * Global registers
 * ============================================================================ */

#define ALC_ID                           0x0000u
#define ALC_CONFIG                       0x0004u
#define ALC_CTRL                         0x0008u
#define ALC_STATUS                       0x000Cu
#define ALC_IRQ_ENABLE                   0x0010u
#define ALC_IRQ_STATUS                   0x0014u
#define ALC_ERR_STATUS                   0x0018u
#define ALC_ERR_INFO                     0x001Cu
#define ALC_ERR_TAG                      0x0020u
#define ALC_WDOG_LIMIT                   0x0024u
#define ALC_CWERR_SLOT                   0x0028u
#define ALC_CWERR_TAG                    0x002Cu
#define ALC_CORE_BUSY                    0x0030u

#define ALC_ID_VALUE                     0x414C4331u

#define ALC_CONFIG_NUM_CORES_SHIFT       0
#define ALC_CONFIG_NUM_CORES_MASK        0x000000FFu
#define ALC_CONFIG_MAX_COUPLES_SHIFT     8
#define ALC_CONFIG_MAX_COUPLES_MASK      0x000FFF00u
#define ALC_CONFIG_ADDR_WIDTH_SHIFT      20
#define ALC_CONFIG_ADDR_WIDTH_MASK       0x0FF00000u

#define ALC_CTRL_DISPATCH_HOLD           0x00000001u

#define ALC_STATUS_RINGS_ACTIVE          0x00000001u
#define ALC_STATUS_CORES_BUSY            0x00000002u
#define ALC_STATUS_CWERR                 0x00000004u

/* IRQ_ENABLE and IRQ_STATUS */
#define ALC_IRQ_RECORD                   0x00000001u
#define ALC_IRQ_JOB_ERR                  0x00000002u
#define ALC_IRQ_RING_HALT                0x00000004u
#define ALC_IRQ_CWRITE_ERR               0x00000008u
#define ALC_IRQ_ABORT_DONE_SHIFT         4
#define ALC_IRQ_ABORT_DONE_MASK          0x000000F0u
#define ALC_IRQ_ABORT_DONE(r)            (0x00000010u << (r))

#define ALC_ERR_STATUS_VALID             0x00000001u
#define ALC_ERR_STATUS_OVERFLOW          0x00000002u
#define ALC_ERR_STATUS_CODE_SHIFT        8
#define ALC_ERR_STATUS_CODE_MASK         0x0000FF00u
#define ALC_ERR_INFO_SLOT_SHIFT          0
#define ALC_ERR_INFO_SLOT_MASK           0x0000FFFFu
#define ALC_ERR_INFO_RING_SHIFT          16
#define ALC_ERR_INFO_RING_MASK           0x00030000u

#define ALC_CWERR_SLOT_SLOT_SHIFT        0
#define ALC_CWERR_SLOT_SLOT_MASK         0x0000FFFFu
#define ALC_CWERR_SLOT_PENDING           0x80000000u

/* ============================================================================
 * Descriptor rings and completion ring
 * ============================================================================ */

#define ALC_NUM_RINGS                    4
#define ALC_RING(r)                      (0x0100u + 0x20u * (r))
#define ALC_CRING                        0x0180u

#define ALC_RING_BASE_LO                 0x00u
#define ALC_RING_BASE_HI                 0x04u
#define ALC_RING_SIZE                    0x08u
#define ALC_RING_PROD                    0x0Cu
#define ALC_RING_CONS                    0x10u
#define ALC_RING_CTRL                    0x14u
#define ALC_RING_STATUS                  0x18u

#define ALC_RING_BASE_LO_MASK            0xFFFFFFC0u
#define ALC_CRING_BASE_LO_MASK           0xFFFFFFF0u
#define ALC_RING_BASE_HI_MASK            0x0000FFFFu
#define ALC_RING_SIZE_MASK               0x0000000Fu
#define ALC_RING_INDEX_MASK              0x0000FFFFu

#define ALC_RING_CTRL_ENABLE             0x00000001u
#define ALC_RING_CTRL_ABORT              0x00000002u

#define ALC_RING_STATUS_ACTIVE           0x00000001u
#define ALC_RING_STATUS_HALTED           0x00000002u
#define ALC_RING_STATUS_ABORT_BUSY       0x00000004u
#define ALC_RING_STATUS_READS_PENDING    0x00000008u

#define ALC_CRING_STATUS_FULL            0x00000001u
#define ALC_CRING_STATUS_WRITING         0x00000002u

/* ============================================================================
 * Code profiles
 * ============================================================================ */

#define ALC_NUM_PROFILES                 8
#define ALC_NUM_MASKS                    6
#define ALC_NUM_CIRC_ROWS                7
#define ALC_NUM_SCALE_WORDS              4
#define ALC_PROFILE(p)                   (0x1000u + 0x200u * (p))

#define ALC_PROF_CTRL                    0x000u
#define ALC_PROF_STATUS                  0x004u
#define ALC_PROF_CODE                    0x008u
#define ALC_PROF_P0                      0x00Cu
#define ALC_PROF_Q(r)                    (0x010u + 4u * (r))
#define ALC_PROF_CRC_POLY                0x020u
#define ALC_PROF_CRC_INIT                0x024u
#define ALC_PROF_CRC_LEN                 0x028u
#define ALC_PROF_CIRC_VALID              0x030u
#define ALC_PROF_CIRC_ROW(r)             (0x040u + 4u * (r))
#define ALC_PROF_SCALE(i)                (0x060u + 4u * (i))
#define ALC_PROF_MASK_PERIOD(m)          (0x080u + 0x20u * (m))
#define ALC_PROF_MASK_PATTERN(m, s)      (0x084u + 0x20u * (m) + 4u * (s))

#define ALC_PROF_CTRL_ENABLE             0x00000001u
#define ALC_PROF_STATUS_ENABLED          0x00000001u
#define ALC_PROF_STATUS_LOCKED           0x00000002u
#define ALC_PROF_STATUS_REFS_SHIFT       8
#define ALC_PROF_STATUS_REFS_MASK        0x0000FF00u

#define ALC_CODE_FB_TAPS_SHIFT           0
#define ALC_CODE_FB_TAPS_MASK            0x00000007u
#define ALC_CODE_Y_TAPS_SHIFT            4
#define ALC_CODE_Y_TAPS_MASK             0x000000F0u
#define ALC_CODE_W_TAPS_SHIFT            8
#define ALC_CODE_W_TAPS_MASK             0x00000F00u
#define ALC_CODE_PERIOD_SHIFT            12
#define ALC_CODE_PERIOD_MASK             0x00007000u
#define ALC_CODE_SWAP_EN                 0x00010000u
#define ALC_CODE_WINDOW64                0x00020000u
#define ALC_CODE_PROLOGUE_SHIFT          24
#define ALC_CODE_PROLOGUE_MASK           0x7F000000u

#define ALC_PERM_VALUE_MASK              0x000007FFu
#define ALC_CRC_LEN_MASK                 0x0000003Fu
#define ALC_CIRC_VALID_MASK              0x0000007Fu
#define ALC_CIRC_ENTRY_SHIFT(s)          (3u * (s))
#define ALC_SCALE_ENTRY_SHIFT(e)         (8u * (e))
#define ALC_SCALE_ENTRY_MASK             0x1Fu
#define ALC_MASK_PERIOD_MASK             0x0000003Fu

/* streams of a couple, in stream order */
#define ALC_STREAM_A                     0
#define ALC_STREAM_B                     1
#define ALC_STREAM_Y1                    2
#define ALC_STREAM_W1                    3
#define ALC_STREAM_Y2                    4
#define ALC_STREAM_W2                    5

/* ============================================================================
 * Status codes
 * ============================================================================ */

#define ALC_ST_OK                        0x00u
#define ALC_ST_NOT_CONVERGED             0x01u
#define ALC_ST_BAD_LENGTH                0x10u
#define ALC_ST_PROFILE_DISABLED          0x11u
#define ALC_ST_BAD_MASK                  0x12u
#define ALC_ST_BAD_ITER                  0x13u
#define ALC_ST_BAD_REPLICA               0x14u
#define ALC_ST_BAD_LLR_FORMAT            0x15u
#define ALC_ST_BAD_MODE                  0x16u
#define ALC_ST_BAD_CODE                  0x17u
#define ALC_ST_BAD_PERMUTATION           0x18u
#define ALC_ST_BAD_CIRCULATION           0x19u
#define ALC_ST_BAD_ADDRESS               0x1Au
#define ALC_ST_DESC_READ_ERR             0x20u
#define ALC_ST_LLR_READ_ERR              0x21u
#define ALC_ST_WRITE_ERR                 0x22u
#define ALC_ST_TIMEOUT                   0x23u
#define ALC_ST_ABORTED                   0x24u

/* a record with this status or above counts as an error */
#define ALC_ST_FIRST_ERROR               0x10u

/* ============================================================================
 * Descriptor (64 bytes, 64-byte aligned, little-endian words)
 * ============================================================================ */

struct alc_desc {
  uint32_t word0;
  uint32_t word1;
  uint32_t tag;
  uint32_t reserved3;
  uint64_t llr_addr[4];
  uint64_t dec_addr;
  uint64_t code_addr;
};

#define ALC_DESC_BYTES                   64u

#define ALC_DESC_N_SHIFT                 0
#define ALC_DESC_N_MASK                  0x00000FFFu
#define ALC_DESC_PROFILE_SHIFT           12
#define ALC_DESC_PROFILE_MASK            0x00007000u
#define ALC_DESC_MASK_SHIFT              16
#define ALC_DESC_MASK_MASK               0x00070000u
#define ALC_DESC_ITERATIONS_SHIFT        20
#define ALC_DESC_ITERATIONS_MASK         0x01F00000u
#define ALC_DESC_ES_MODE_SHIFT           25
#define ALC_DESC_ES_MODE_MASK            0x06000000u

#define ALC_DESC_LLR_WIDTH_SHIFT         0
#define ALC_DESC_LLR_WIDTH_MASK          0x0000000Fu
#define ALC_DESC_LSB_SCALE_SHIFT         4
#define ALC_DESC_LSB_SCALE_MASK          0x000003F0u
#define ALC_DESC_REPLICAS_SHIFT          10
#define ALC_DESC_REPLICAS_MASK           0x00001C00u
#define ALC_DESC_REENC_MODE_SHIFT        13
#define ALC_DESC_REENC_MODE_MASK         0x00006000u

#define ALC_ES_OFF                       0u
#define ALC_ES_STABLE                    1u
#define ALC_ES_CRC                       2u
#define ALC_ES_EITHER                    3u

#define ALC_REENC_OFF                    0u
#define ALC_REENC_MOTHER                 1u
#define ALC_REENC_PUNCTURE               2u

/* ============================================================================
 * Completion record (16 bytes, little-endian words)
 * ============================================================================ */

struct alc_record {
  uint32_t tag;
  uint32_t word1;
  uint32_t word2;
  uint32_t crc_value;
};

#define ALC_RECORD_BYTES                 16u

#define ALC_REC_STATUS_SHIFT             0
#define ALC_REC_STATUS_MASK              0x000000FFu
#define ALC_REC_RING_SHIFT               8
#define ALC_REC_RING_MASK                0x00000300u
#define ALC_REC_SLOT_SHIFT               16
#define ALC_REC_SLOT_MASK                0xFFFF0000u

#define ALC_REC_HALF_ITERS_SHIFT         0
#define ALC_REC_HALF_ITERS_MASK          0x0000003Fu
#define ALC_REC_CRC_PASS                 0x00000100u
#define ALC_REC_ENC_END_ERR              0x00000200u
#define ALC_REC_CRC_CHECKED              0x00000400u
#define ALC_REC_CHAN_ERRORS_SHIFT        16
#define ALC_REC_CHAN_ERRORS_MASK         0xFFFF0000u

/* field access on a register or record word */
#define ALC_GET(word, field)             (((word) & field##_MASK) >> field##_SHIFT)
#define ALC_SET(field, value)            (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

#endif /* ALC_REGS_H */
