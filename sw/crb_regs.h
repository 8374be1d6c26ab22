#ifndef CRB_REGS_H
#define CRB_REGS_H

#include <stdint.h>

/* BLOCK IDENTIFIER */
#define CRB_ID_VALUE 0x43524231u

/* CONTROL AND STATUS */
#define CRB_REG_ID            0x000u
#define CRB_REG_CTRL          0x004u
#define CRB_REG_COMMIT        0x008u
#define CRB_REG_STATUS        0x00Cu
#define CRB_REG_IRQ_STATUS    0x010u
#define CRB_REG_IRQ_ENABLE    0x014u
#define CRB_REG_BUF_CMD       0x018u
#define CRB_REG_BUF_STATUS    0x01Cu
#define CRB_REG_BUF_ERR       0x020u
#define CRB_REG_SECT_STATUS   0x024u
#define CRB_REG_SECT_SYNC_POS 0x028u
#define CRB_REG_SECT_BYTES    0x02Cu
#define CRB_REG_CNT_SECTORS   0x030u
#define CRB_REG_CNT_SYNC_MISS 0x034u
#define CRB_REG_CNT_SHORT     0x038u
#define CRB_REG_CNT_LATE_START 0x03Cu
#define CRB_REG_CNT_FAULT     0x040u
#define CRB_REG_CNT_REPLAY    0x044u
#define CRB_REG_CNT_CMD_ERR   0x048u
#define CRB_REG_RB_GAIN       0x060u
#define CRB_REG_RB_FREQ       0x064u
#define CRB_REG_RB_PHASE      0x068u
#define CRB_REG_RB_BASELINE   0x06Cu
#define CRB_REG_RB_COEF(k)    (0x080u + 4u * (uint32_t)(k))

/* DATAPATH SETTINGS (shadowed, take effect at COMMIT) */
#define CRB_REG_FE_GAIN        0x100u
#define CRB_REG_FE_OFFSET      0x104u
#define CRB_REG_FE_AGC         0x108u
#define CRB_REG_FE_BLW         0x10Cu
#define CRB_REG_EQ_COEF(k)     (0x140u + 4u * (uint32_t)(k))
#define CRB_REG_EQ_TARGET      0x168u
#define CRB_REG_EQ_LMS         0x16Cu
#define CRB_REG_EQ_ADAPT_MASK  0x170u
#define CRB_REG_ADAPT_START    0x174u
#define CRB_REG_TR_CTRL        0x180u
#define CRB_REG_TR_PHASE       0x184u
#define CRB_REG_TR_FREQ        0x188u
#define CRB_REG_TR_GAIN_ACQ    0x18Cu
#define CRB_REG_TR_GAIN_TRK    0x190u
#define CRB_REG_TR_SWITCH      0x194u
#define CRB_REG_TR_ZPS_TARGET  0x198u
#define CRB_REG_TR_LOCK        0x19Cu
#define CRB_REG_VIT_MASK       0x1C0u
#define CRB_REG_VIT_CTRL       0x1C4u
#define CRB_REG_SYNC_PATTERN   0x1D0u
#define CRB_REG_SYNC_CTRL      0x1D4u
#define CRB_REG_SYNC_WIN_START 0x1D8u
#define CRB_REG_SYNC_WIN_LEN   0x1DCu
#define CRB_REG_SECTOR_BYTES   0x1E0u
#define CRB_REG_ERASE_GUARD    0x1E4u
#define CRB_REG_CAPT_TAIL      0x1E8u
#define CRB_REG_FLT_SAT        0x200u
#define CRB_REG_FLT_TA         0x204u
#define CRB_REG_FLT_DROP       0x208u
#define CRB_REG_FLT_LOL        0x20Cu
#define CRB_REG_FLT_MASK       0x210u
#define CRB_REG_FLT_HOLDOFF    0x214u
#define CRB_REG_FLT_AUTOLOCK   0x218u
#define CRB_REG_FLT_TA_COMP    0x21Cu
#define CRB_REG_FLT_SPAN_MERGE 0x220u

/* Alternate settings used by a replay pass */
#define CRB_REG_ALT_FE_GAIN       0x280u
#define CRB_REG_ALT_FE_OFFSET     0x284u
#define CRB_REG_ALT_FE_AGC        0x288u
#define CRB_REG_ALT_FE_BLW        0x28Cu
#define CRB_REG_ALT_FLT_TA        0x290u
#define CRB_REG_ALT_FLT_TA_COMP   0x294u
#define CRB_REG_ALT_EQ_LMS        0x298u
#define CRB_REG_ALT_EQ_ADAPT_MASK 0x29Cu
#define CRB_REG_ALT_SYNC_TOL      0x2A0u
#define CRB_REG_ALT_ERASE_GUARD   0x2A4u
#define CRB_REG_ALT_TR_MODE       0x2A8u
#define CRB_REG_ALT_TR_GAIN_ACQ   0x2ACu
#define CRB_REG_ALT_TR_GAIN_TRK   0x2B0u
#define CRB_REG_ALT_SPAN          0x2B4u

/* TENTATIVE DETECTOR TABLES */
#define CRB_FDTS_PLANES 16u
#define CRB_FDTS_TERMS  8u
#define CRB_REG_FDTS_PLANE_TRIT(p) (0x400u + 0x20u * (uint32_t)(p))
#define CRB_REG_FDTS_PLANE_BASE(p) (0x404u + 0x20u * (uint32_t)(p))
#define CRB_REG_FDTS_PLANE_FB0(p)  (0x408u + 0x20u * (uint32_t)(p))
#define CRB_REG_FDTS_PLANE_FB1(p)  (0x40Cu + 0x20u * (uint32_t)(p))
#define CRB_REG_FDTS_PLANE_FB2(p)  (0x410u + 0x20u * (uint32_t)(p))
#define CRB_REG_FDTS_MAP_CODE(t)   (0x600u + 0x08u * (uint32_t)(t))
#define CRB_REG_FDTS_MAP_CTX(t)    (0x604u + 0x08u * (uint32_t)(t))

#define CRB_FDTS_TRIT_D_SHIFT(k)   (2u * (uint32_t)(k))
#define CRB_FDTS_TRIT_D_MASK(k)    (0x3u << CRB_FDTS_TRIT_D_SHIFT(k))
#define CRB_FDTS_TRIT_ZERO         0x0u
#define CRB_FDTS_TRIT_PLUS         0x1u
#define CRB_FDTS_TRIT_MINUS        0x3u
#define CRB_FDTS_BASE_MASK         0x000FFFFFu
#define CRB_FDTS_FB_MASK           0x000FFFFFu
#define CRB_FDTS_CODE_SHIFT(p)     (2u * (uint32_t)(p))
#define CRB_FDTS_CODE_MASK(p)      (0x3u << CRB_FDTS_CODE_SHIFT(p))
#define CRB_FDTS_CODE_IGNORE       0x0u
#define CRB_FDTS_CODE_ONE          0x1u
#define CRB_FDTS_CODE_ZERO         0x2u
#define CRB_FDTS_CTX_MASK          0x000000FFu

/* CTRL */
#define CRB_CTRL_CAPTURE_EN   (1u << 0)
#define CRB_CTRL_AUTO_RETRY   (1u << 1)
#define CRB_CTRL_AUTO_RELEASE (1u << 2)

/* COMMIT */
#define CRB_COMMIT_REQUEST (1u << 0)
#define CRB_COMMIT_PENDING (1u << 0)

/* STATUS */
#define CRB_STATUS_COMMIT_PENDING (1u << 0)
#define CRB_STATUS_DRAINED        (1u << 1)
#define CRB_STATUS_IN_SECTOR      (1u << 2)
#define CRB_STATUS_REPLAY_PENDING (1u << 3)
#define CRB_STATUS_REPLAYING      (1u << 4)
#define CRB_STATUS_NEXT_TAG_SHIFT 8u
#define CRB_STATUS_NEXT_TAG_MASK  (0xFFu << CRB_STATUS_NEXT_TAG_SHIFT)

/* IRQ_STATUS AND IRQ_ENABLE */
#define CRB_IRQ_SECTOR_DONE (1u << 0)
#define CRB_IRQ_SYNC_MISS   (1u << 1)
#define CRB_IRQ_SHORT       (1u << 2)
#define CRB_IRQ_LATE_START  (1u << 3)
#define CRB_IRQ_FAULT       (1u << 4)
#define CRB_IRQ_CMD_ERROR   (1u << 5)
#define CRB_IRQ_OVERFLOW    (1u << 6)
#define CRB_IRQ_REPLAY_DONE (1u << 7)
#define CRB_IRQ_LOCK_LOST   (1u << 8)
#define CRB_IRQ_ALL         0x1FFu

/* BUF_CMD */
#define CRB_BUF_CMD_OP_SHIFT  0u
#define CRB_BUF_CMD_OP_MASK   (0x7u << CRB_BUF_CMD_OP_SHIFT)
#define CRB_BUF_CMD_TAG_SHIFT 8u
#define CRB_BUF_CMD_TAG_MASK  (0xFFu << CRB_BUF_CMD_TAG_SHIFT)
#define CRB_CMD_LOCK    1u
#define CRB_CMD_REPLAY  2u
#define CRB_CMD_RELEASE 3u
#define CRB_CMD_CANCEL  4u
#define CRB_BUF_CMD(op, tag) \
  ((((uint32_t)(op) << CRB_BUF_CMD_OP_SHIFT) & CRB_BUF_CMD_OP_MASK) | \
   (((uint32_t)(tag) << CRB_BUF_CMD_TAG_SHIFT) & CRB_BUF_CMD_TAG_MASK))

/* BUF_STATUS */
#define CRB_BUF_STATUS_STATE_SHIFT 0u
#define CRB_BUF_STATUS_STATE_MASK  (0x7u << CRB_BUF_STATUS_STATE_SHIFT)
#define CRB_BUF_STATUS_REPLAY_PENDING (1u << 3)
#define CRB_BUF_STATUS_TAG_SHIFT   8u
#define CRB_BUF_STATUS_TAG_MASK    (0xFFu << CRB_BUF_STATUS_TAG_SHIFT)
#define CRB_BUF_STATUS_LOCK_LOST   (1u << 16)
#define CRB_BUF_STATUS_SPAN_OVERFLOW (1u << 17)
#define CRB_BUF_STATUS_SPAN_COUNT_SHIFT 18u
#define CRB_BUF_STATUS_SPAN_COUNT_MASK (0x7u << CRB_BUF_STATUS_SPAN_COUNT_SHIFT)
#define CRB_BUF_EMPTY     0u
#define CRB_BUF_CAPTURING 1u
#define CRB_BUF_HELD      2u
#define CRB_BUF_LOCKED    3u
#define CRB_BUF_REPLAYING 4u
#define CRB_BUF_INVALID   5u

/* BUF_ERR */
#define CRB_BUF_ERR_TAG       (1u << 0)
#define CRB_BUF_ERR_BUSY      (1u << 1)
#define CRB_BUF_ERR_OVERFLOW  (1u << 2)
#define CRB_BUF_ERR_CANCELLED (1u << 3)

/* SECT_STATUS */
#define CRB_SECT_TAG_SHIFT    0u
#define CRB_SECT_TAG_MASK     (0xFFu << CRB_SECT_TAG_SHIFT)
#define CRB_SECT_SYNC_FOUND   (1u << 8)
#define CRB_SECT_SYNC_MISS    (1u << 9)
#define CRB_SECT_SHORT        (1u << 10)
#define CRB_SECT_LATE         (1u << 11)
#define CRB_SECT_REPLAY       (1u << 12)
#define CRB_SECT_FAULT        (1u << 13)
#define CRB_SECT_LOCKED       (1u << 14)
#define CRB_SECT_ABORT        (1u << 15)
#define CRB_SECT_KINDS_SHIFT  16u
#define CRB_SECT_KINDS_MASK   (0xFu << CRB_SECT_KINDS_SHIFT)
#define CRB_SECT_KIND_SAT     (1u << 16)
#define CRB_SECT_KIND_TA      (1u << 17)
#define CRB_SECT_KIND_DROPOUT (1u << 18)
#define CRB_SECT_KIND_LOL     (1u << 19)
#define CRB_SECT_SPAN_OVERFLOW (1u << 20)
#define CRB_SECT_RETIMED      (1u << 21)
#define CRB_SECT_SYNC_POS_MASK 0xFFFFu
#define CRB_SECT_BYTES_MASK   0x1FFFu

/* READBACK FIELDS */
#define CRB_RB_GAIN_MASK     0x3FFu
#define CRB_RB_FREQ_MASK     0xFFFFFu
#define CRB_RB_PHASE_MASK    0x7FFFFFu
#define CRB_RB_PHASE_FRAC    16u
#define CRB_RB_BASELINE_MASK 0x3FFu
#define CRB_RB_COEF_MASK     0x3FFu

/* SETTING FIELDS */
#define CRB_FE_GAIN_MASK        0x3FFu
#define CRB_FE_GAIN_ONE         0x100u
#define CRB_FE_OFFSET_MASK      0x3FFu
#define CRB_LOOP_SHIFT_MASK     0x1Fu
#define CRB_LOOP_ENABLE         (1u << 8)
#define CRB_EQ_COEF_MASK        0x3FFu
#define CRB_EQ_TARGET_TAP_SHIFT(k) (8u * (uint32_t)(k))
#define CRB_EQ_TARGET_TAP_MASK(k)  (0xFFu << CRB_EQ_TARGET_TAP_SHIFT(k))
#define CRB_EQ_LMS_SHIFT_MASK   0xFu
#define CRB_EQ_LMS_ENABLE       (1u << 4)
#define CRB_EQ_LMS_COEF_ADAPTED (1u << 5)
#define CRB_EQ_ADAPT_MASK_MASK  0x3FFu
#define CRB_ADAPT_START_MASK    0x7FFu
#define CRB_TR_CTRL_LOOP_EN     (1u << 0)
#define CRB_TR_CTRL_ZPS_EN      (1u << 1)
#define CRB_TR_PHASE_MASK       0x7Fu
#define CRB_TR_FREQ_MASK        0xFFFFFu
#define CRB_TR_GAIN_PROP_SHIFT  0u
#define CRB_TR_GAIN_PROP_MASK   (0x1Fu << CRB_TR_GAIN_PROP_SHIFT)
#define CRB_TR_GAIN_INT_SHIFT   8u
#define CRB_TR_GAIN_INT_MASK    (0x1Fu << CRB_TR_GAIN_INT_SHIFT)
#define CRB_TR_SWITCH_MASK      0x7FFu
#define CRB_TR_ZPS_TARGET_MASK  0x7Fu
#define CRB_TR_LOCK_THRESHOLD_SHIFT 0u
#define CRB_TR_LOCK_THRESHOLD_MASK (0xFFFFu << CRB_TR_LOCK_THRESHOLD_SHIFT)
#define CRB_TR_LOCK_COUNT_SHIFT 16u
#define CRB_TR_LOCK_COUNT_MASK  (0xFFu << CRB_TR_LOCK_COUNT_SHIFT)
#define CRB_ALT_TR_MODE_MASK    0x3u
#define CRB_TR_MODE_HELD        0u
#define CRB_TR_MODE_RETIMED     1u
#define CRB_TR_MODE_AUTO        2u
#define CRB_ALT_SPAN_EN         (1u << 0)
#define CRB_ALT_SPAN_LEAD_SHIFT 4u
#define CRB_ALT_SPAN_LEAD_MASK  (0xFu << CRB_ALT_SPAN_LEAD_SHIFT)
#define CRB_ALT_SPAN_FREEZE_SHIFT 8u
#define CRB_ALT_SPAN_FREEZE_MASK (0xFu << CRB_ALT_SPAN_FREEZE_SHIFT)
#define CRB_ALT_SPAN_FREEZE_TIMING (1u << 8)
#define CRB_ALT_SPAN_FREEZE_LMS (1u << 9)
#define CRB_ALT_SPAN_FREEZE_GAIN (1u << 10)
#define CRB_ALT_SPAN_FREEZE_BLW (1u << 11)
#define CRB_VIT_MASK_MASK       0xFFFFu
#define CRB_VIT_BM_SHIFT_MASK   0x7u
#define CRB_SYNC_LEN_SHIFT      0u
#define CRB_SYNC_LEN_MASK       (0x3Fu << CRB_SYNC_LEN_SHIFT)
#define CRB_SYNC_TOL_SHIFT      8u
#define CRB_SYNC_TOL_MASK       (0x7u << CRB_SYNC_TOL_SHIFT)
#define CRB_ALT_SYNC_TOL_MASK   0x7u
#define CRB_SYNC_WIN_MASK       0xFFFFu
#define CRB_SECTOR_BYTES_MASK   0x1FFFu
#define CRB_SECTOR_BYTES_MAX    4864u
#define CRB_ERASE_GUARD_MASK    0xFu
#define CRB_CAPT_TAIL_MASK      0x1Fu
#define CRB_FLT_SAT_COUNT_SHIFT 0u
#define CRB_FLT_SAT_COUNT_MASK  (0xFFu << CRB_FLT_SAT_COUNT_SHIFT)
#define CRB_FLT_SAT_WINDOW_SHIFT 8u
#define CRB_FLT_SAT_WINDOW_MASK (0xFFu << CRB_FLT_SAT_WINDOW_SHIFT)
#define CRB_FLT_TA_SET_SHIFT    0u
#define CRB_FLT_TA_SET_MASK     (0x3FFu << CRB_FLT_TA_SET_SHIFT)
#define CRB_FLT_TA_CLEAR_SHIFT  16u
#define CRB_FLT_TA_CLEAR_MASK   (0x3FFu << CRB_FLT_TA_CLEAR_SHIFT)
#define CRB_FLT_DROP_LEVEL_SHIFT 0u
#define CRB_FLT_DROP_LEVEL_MASK (0x3FFu << CRB_FLT_DROP_LEVEL_SHIFT)
#define CRB_FLT_DROP_TIME_SHIFT 16u
#define CRB_FLT_DROP_TIME_MASK  (0xFFu << CRB_FLT_DROP_TIME_SHIFT)
#define CRB_FLT_LOL_ERROR_SHIFT 0u
#define CRB_FLT_LOL_ERROR_MASK  (0xFFFFu << CRB_FLT_LOL_ERROR_SHIFT)
#define CRB_FLT_LOL_ACQ_SHIFT   16u
#define CRB_FLT_LOL_ACQ_MASK    (0xFFFFu << CRB_FLT_LOL_ACQ_SHIFT)

/* Per fault a 5-bit action mask in FLT_MASK */
#define CRB_FLT_MASK_SAT_SHIFT     0u
#define CRB_FLT_MASK_TA_SHIFT      8u
#define CRB_FLT_MASK_DROPOUT_SHIFT 16u
#define CRB_FLT_MASK_LOL_SHIFT     24u
#define CRB_FLT_ACT_FREEZE_TIMING  (1u << 0)
#define CRB_FLT_ACT_FREEZE_LMS     (1u << 1)
#define CRB_FLT_ACT_FREEZE_GAIN    (1u << 2)
#define CRB_FLT_ACT_FREEZE_BLW     (1u << 3)
#define CRB_FLT_ACT_ERASE          (1u << 4)
#define CRB_FLT_HOLDOFF_MASK       0xFFu
#define CRB_FLT_AUTOLOCK_SAT       (1u << 0)
#define CRB_FLT_AUTOLOCK_TA        (1u << 1)
#define CRB_FLT_AUTOLOCK_DROPOUT   (1u << 2)
#define CRB_FLT_AUTOLOCK_LOL       (1u << 3)
#define CRB_FLT_AUTOLOCK_SYNC_MISS (1u << 4)
#define CRB_FLT_TA_COMP_MODE       (1u << 0)
#define CRB_FLT_SPAN_MERGE_MASK    0xFFu

/* RESET VALUES OF THE SHADOWED SETTINGS */
#define CRB_RESET_FE_GAIN         0x00000100u
#define CRB_RESET_FE_OFFSET       0x00000000u
#define CRB_RESET_FE_AGC          0x00000008u
#define CRB_RESET_FE_BLW          0x00000008u
#define CRB_RESET_EQ_COEF3        0x00000066u /* 102, the other taps 0 */
#define CRB_RESET_EQ_TARGET       0x00FD0D20u
#define CRB_RESET_EQ_LMS          0x00000008u
#define CRB_RESET_EQ_ADAPT_MASK   0x000003F7u
#define CRB_RESET_ADAPT_START     0x00000180u
#define CRB_RESET_TR_CTRL         0x00000000u
#define CRB_RESET_TR_PHASE        0x00000000u
#define CRB_RESET_TR_FREQ         0x00000000u
#define CRB_RESET_TR_GAIN_ACQ     0x00000C04u
#define CRB_RESET_TR_GAIN_TRK     0x00000D07u
#define CRB_RESET_TR_SWITCH       0x00000180u
#define CRB_RESET_TR_ZPS_TARGET   0x00000000u
#define CRB_RESET_TR_LOCK         0x00200400u
#define CRB_RESET_VIT_MASK        0x0000FFFFu
#define CRB_RESET_VIT_CTRL        0x00000004u
#define CRB_RESET_SYNC_PATTERN    0xDDE14975u
#define CRB_RESET_SYNC_CTRL       0x00000220u
#define CRB_RESET_SYNC_WIN_START  0x00000000u
#define CRB_RESET_SYNC_WIN_LEN    0x00000800u
#define CRB_RESET_SECTOR_BYTES    0x00001000u
#define CRB_RESET_ERASE_GUARD     0x00000002u
#define CRB_RESET_CAPT_TAIL       0x0000000Cu
#define CRB_RESET_FLT_SAT         0x00001008u
#define CRB_RESET_FLT_TA          0x00C80190u
#define CRB_RESET_FLT_DROP        0x00100008u
#define CRB_RESET_FLT_LOL         0x01000400u
#define CRB_RESET_FLT_MASK        0x1E1F1F1Fu
#define CRB_RESET_FLT_HOLDOFF     0x00000008u
#define CRB_RESET_FLT_AUTOLOCK    0x0000001Eu
#define CRB_RESET_FLT_TA_COMP     0x00000001u
#define CRB_RESET_FLT_SPAN_MERGE  0x00000028u
/* Every other ALT_ register resets to the value of its normal copy. */
#define CRB_RESET_ALT_TR_MODE     0x00000002u
#define CRB_RESET_ALT_TR_GAIN_ACQ 0x00000C04u
#define CRB_RESET_ALT_TR_GAIN_TRK 0x00000D07u
#define CRB_RESET_ALT_SPAN        0x00000F21u

/* ACCESS */
static inline uint32_t crb_read(volatile const uint32_t *base, uint32_t offset)
{
  return base[offset >> 2];
}

static inline void crb_write(volatile uint32_t *base, uint32_t offset, uint32_t value)
{
  base[offset >> 2] = value;
}

#endif /* CRB_REGS_H */
