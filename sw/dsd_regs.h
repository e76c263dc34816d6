/* Doune-SD registers, descriptor and status record as software sees them */
#ifndef DSD_REGS_H
#define DSD_REGS_H

/* Register offsets in bytes */
#define DSD_REG_ID            0x000u
#define DSD_REG_CTRL          0x004u
#define DSD_REG_STATUS        0x008u
#define DSD_REG_IRQ_STATUS    0x00Cu
#define DSD_REG_IRQ_ENABLE    0x010u
#define DSD_REG_RING_BASE     0x014u
#define DSD_REG_RING_SIZE     0x018u
#define DSD_REG_RING_HEAD     0x01Cu
#define DSD_REG_RING_TAIL     0x020u
#define DSD_REG_ILL_COND      0x024u
#define DSD_REG_INPUT_TIMEOUT 0x028u
#define DSD_REG_COUNTER_CTRL  0x02Cu
#define DSD_REG_COUNTERS      0x100u
#define DSD_REG_COUNTERS_END  0x1FFu

#define DSD_ID_VALUE 0x44534401u

/* CTRL */
#define DSD_CTRL_ENABLE_SHIFT 0
#define DSD_CTRL_ENABLE_MASK  0x00000001u
#define DSD_CTRL_ABORT_SHIFT  1
#define DSD_CTRL_ABORT_MASK   0x00000002u

/* STATUS */
#define DSD_STATUS_BUSY_SHIFT     0
#define DSD_STATUS_BUSY_MASK      0x00000001u
#define DSD_STATUS_HALTED_SHIFT   1
#define DSD_STATUS_HALTED_MASK    0x00000002u
#define DSD_STATUS_ABORTING_SHIFT 2
#define DSD_STATUS_ABORTING_MASK  0x00000004u
#define DSD_STATUS_CODE_SHIFT     4
#define DSD_STATUS_CODE_MASK      0x000000F0u
#define DSD_STATUS_JOBS_SHIFT     8
#define DSD_STATUS_JOBS_MASK      0x00000300u

/* IRQ_STATUS and IRQ_ENABLE */
#define DSD_IRQ_JOB_DONE_SHIFT   0
#define DSD_IRQ_JOB_DONE_MASK    0x00000001u
#define DSD_IRQ_JOB_ERROR_SHIFT  1
#define DSD_IRQ_JOB_ERROR_MASK   0x00000002u
#define DSD_IRQ_BUS_ERROR_SHIFT  2
#define DSD_IRQ_BUS_ERROR_MASK   0x00000004u
#define DSD_IRQ_ABORT_DONE_SHIFT 3
#define DSD_IRQ_ABORT_DONE_MASK  0x00000008u
#define DSD_IRQ_ALL_MASK         0x0000000Fu

/* Ring and unit settings */
#define DSD_RING_BASE_SHIFT     6
#define DSD_RING_BASE_MASK      0xFFFFFFC0u
#define DSD_RING_INDEX_SHIFT    0
#define DSD_RING_INDEX_MASK     0x0000FFFFu
#define DSD_ILL_COND_SHIFT      0
#define DSD_ILL_COND_MASK       0x0000FFFFu
#define DSD_ILL_COND_RESET      0x0010u
#define DSD_INPUT_TIMEOUT_SHIFT 0
#define DSD_INPUT_TIMEOUT_MASK  0x00FFFFFFu
#define DSD_INPUT_TIMEOUT_RESET 0x010000u

/* COUNTER_CTRL, reads as zero */
#define DSD_COUNTER_CTRL_CLEAR_SHIFT 0
#define DSD_COUNTER_CTRL_CLEAR_MASK  0x00000001u

/* Health counters, read-only, saturating */
#define DSD_REG_S1_CAP_HITS        0x100u
#define DSD_REG_S2_CAP_HITS        0x104u
#define DSD_REG_PRUNES             0x108u
#define DSD_REG_COUNTER_BEAT_ML    0x10Cu
#define DSD_REG_LLR_SATURATIONS    0x110u
#define DSD_REG_ILL_COND_GROUPS    0x114u
#define DSD_REG_NUMERIC_ERASED_RES 0x118u
#define DSD_REG_SIGMA0_PRBS        0x11Cu
#define DSD_REG_SATURATED_PRBS     0x120u
#define DSD_REG_ERASED_RES         0x124u
#define DSD_REG_DETECTED_RES       0x128u
#define DSD_REG_NODE_VISITS        0x12Cu
#define DSD_REG_JOBS_BY_CODE(code) (0x130u + 4u * (code))
#define DSD_REG_VOTES(interferer, modulation) \
  (0x14Cu + 4u * (4u * (interferer) + (modulation)))
#define DSD_REG_RERUNS             0x16Cu
#define DSD_REG_RESUMES            0x170u
#define DSD_REG_DROPPED_LEVELS     0x174u
#define DSD_REG_STALE_PACKETS      0x178u
#define DSD_REG_ITERATIVE_RES      0x17Cu
#define DSD_REG_APRI_DROPPED_PACKETS 0x180u
#define DSD_REG_APRI_CLAMPED_BYTES 0x184u
#define DSD_REG_NR_MISMATCH_JOBS   0x188u

/* Completion codes */
#define DSD_STATUS_OK            0u
#define DSD_STATUS_FIELD_ERROR   1u
#define DSD_STATUS_BUS_ERROR     2u
#define DSD_STATUS_LENGTH_ERROR  3u
#define DSD_STATUS_FRAMING_ERROR 4u
#define DSD_STATUS_INPUT_TIMEOUT 5u
#define DSD_STATUS_ABORTED       6u
#define DSD_STATUS_NR_MISMATCH   7u

/* Receive antenna counts in the NR field; codes 2 and 3 are rejected */
#define DSD_NR_4 0u
#define DSD_NR_8 1u

/* Modulations in the MOD field */
#define DSD_MOD_QPSK   0u
#define DSD_MOD_16QAM  1u
#define DSD_MOD_64QAM  2u
#define DSD_MOD_256QAM 3u

/* Descriptor: 64 bytes, little-endian 32-bit words */
#define DSD_DESC_BYTES 64u
#define DSD_DESC_WORDS 16u

/* Word 0 */
#define DSD_DESC_SEQ_WORD  0
#define DSD_DESC_SEQ_SHIFT 0
#define DSD_DESC_SEQ_MASK  0x0000FFFFu
#define DSD_DESC_APRI_WORD  0
#define DSD_DESC_APRI_SHIFT 16
#define DSD_DESC_APRI_MASK  0x00010000u

/* Word 1 */
#define DSD_DESC_NT_WORD     1
#define DSD_DESC_NT_SHIFT    0
#define DSD_DESC_NT_MASK     0x00000007u
#define DSD_DESC_NS_WORD     1
#define DSD_DESC_NS_SHIFT    4
#define DSD_DESC_NS_MASK     0x00000070u
#define DSD_DESC_NI_WORD     1
#define DSD_DESC_NI_SHIFT    8
#define DSD_DESC_NI_MASK     0x00000300u
#define DSD_DESC_NR_WORD     1
#define DSD_DESC_NR_SHIFT    10
#define DSD_DESC_NR_MASK     0x00000C00u
#define DSD_DESC_ORDER_WORD  1
#define DSD_DESC_ORDER_SHIFT 12
#define DSD_DESC_ORDER_MASK  0x00001000u
#define DSD_DESC_MOD_WORD    1
#define DSD_DESC_MOD_SHIFT   16
#define DSD_DESC_MOD_MASK    0x00FF0000u
#define DSD_DESC_MOD_LAYER_SHIFT(layer) (16 + 2 * (layer))
#define DSD_DESC_CAND_WORD   1
#define DSD_DESC_CAND_SHIFT  24
#define DSD_DESC_CAND_MASK   0xFF000000u
#define DSD_DESC_CAND_INTERFERER_SHIFT(interferer) (24 + 4 * (interferer))

/* Word 2 */
#define DSD_DESC_SYM_FIRST_WORD  2
#define DSD_DESC_SYM_FIRST_SHIFT 0
#define DSD_DESC_SYM_FIRST_MASK  0x0000000Fu
#define DSD_DESC_SYM_COUNT_WORD  2
#define DSD_DESC_SYM_COUNT_SHIFT 4
#define DSD_DESC_SYM_COUNT_MASK  0x000000F0u
#define DSD_DESC_PRB_FIRST_WORD  2
#define DSD_DESC_PRB_FIRST_SHIFT 8
#define DSD_DESC_PRB_FIRST_MASK  0x0001FF00u
#define DSD_DESC_PRB_COUNT_WORD  2
#define DSD_DESC_PRB_COUNT_SHIFT 17
#define DSD_DESC_PRB_COUNT_MASK  0x03FE0000u

/* Word 3 */
#define DSD_DESC_T1_WORD         3
#define DSD_DESC_T1_SHIFT        0
#define DSD_DESC_T1_MASK         0x000000FFu
#define DSD_DESC_B_WORD          3
#define DSD_DESC_B_SHIFT         8
#define DSD_DESC_B_MASK          0x00FFFF00u
#define DSD_DESC_B_LEVEL_SHIFT(level) (8 + 4 * ((level) - 1))
#define DSD_DESC_LLR_SCALE_WORD  3
#define DSD_DESC_LLR_SCALE_SHIFT 24
#define DSD_DESC_LLR_SCALE_MASK  0xFF000000u

/* Word 4 */
#define DSD_DESC_LMAX_WORD   4
#define DSD_DESC_LMAX_SHIFT  0
#define DSD_DESC_LMAX_MASK   0x0000FFFFu
#define DSD_DESC_N_WORD      4
#define DSD_DESC_N_SHIFT     16
#define DSD_DESC_N_MASK      0x00FF0000u
#define DSD_DESC_VBIAS_WORD  4
#define DSD_DESC_VBIAS_SHIFT 24
#define DSD_DESC_VBIAS_MASK  0xFF000000u

/* Word 5 */
#define DSD_DESC_G_WORD  5
#define DSD_DESC_G_SHIFT 0
#define DSD_DESC_G_MASK  0x000001FFu
#define DSD_DESC_APRI_SCALE_WORD  5
#define DSD_DESC_APRI_SCALE_SHIFT 16
#define DSD_DESC_APRI_SCALE_MASK  0x00FF0000u
/* APRI_SCALE is unsigned Q2.6: metric units (2^-6 LLR) per a-priori LSB */
#define DSD_APRI_SCALE_FRAC 6

/* Status record: descriptor bytes 48 to 63, words 12 to 15 */
#define DSD_STATUS_OFFSET          48u
#define DSD_STATUS_REC_WORD        12
#define DSD_STATUS_REC_CODE_SHIFT  0
#define DSD_STATUS_REC_CODE_MASK   0x0000000Fu
#define DSD_STATUS_REC_DONE_SHIFT  8
#define DSD_STATUS_REC_DONE_MASK   0x00000100u
#define DSD_STATUS_REC_SEQ_SHIFT   16
#define DSD_STATUS_REC_SEQ_MASK    0xFFFF0000u
#define DSD_STATUS_REC_OUTPUT_WORD 13
#define DSD_STATUS_REC_ERASED_WORD 14

#endif /* DSD_REGS_H */
