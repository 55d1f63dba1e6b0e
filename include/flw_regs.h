/* ==========================================================================
 * flw_regs.h : Fleawort-RDC register offsets and fields
 * ========================================================================== */

#ifndef FLW_REGS_H
#define FLW_REGS_H

/* Offsets */
#define FLW_ID                  0x000u
#define FLW_VERSION             0x004u
#define FLW_CTRL                0x008u
#define FLW_BANK_SWITCH         0x00Cu
#define FLW_IRQ_STATUS          0x010u
#define FLW_IRQ_ENABLE          0x014u
#define FLW_STATUS              0x018u
#define FLW_SYNC_CFG            0x020u
#define FLW_FE_CFG              0x024u
#define FLW_ITR_CFG             0x028u
#define FLW_EQ_CFG              0x02Cu
#define FLW_DET_CFG             0x030u
#define FLW_LDPC_CFG            0x034u
#define FLW_TA_CFG              0x038u
#define FLW_TRAIN_CTRL          0x03Cu
#define FLW_ZONE_FREQ(z)        (0x040u + 8u * (z))
#define FLW_ZONE_CTRL(z)        (0x044u + 8u * (z))
#define FLW_ZONE_PRECOMP(z)     (0x080u + 4u * (z))
#define FLW_ITR_TAPS(z)         (0x0A0u + 4u * (z))
#define FLW_EQ_SHADOW(i)        (0x100u + 4u * (i))
#define FLW_EQ_ACTIVE(i)        (0x110u + 4u * (i))
#define FLW_TARGET_SHADOW       0x120u
#define FLW_TARGET_ACTIVE       0x124u
#define FLW_PRED_SHADOW(p)      (0x140u + 4u * (p))
#define FLW_PRED_ACTIVE(p)      (0x180u + 4u * (p))
#define FLW_LIMIT_SHADOW        0x1C0u
#define FLW_LIMIT_ACTIVE        0x1C4u
#define FLW_AVG_CTRL            0x1D0u
#define FLW_AVG_LBA_LO          0x1D4u
#define FLW_AVG_LBA_HI          0x1D8u
#define FLW_AVG_STATUS          0x1DCu
#define FLW_CNT_CLEAN           0x200u
#define FLW_CNT_CORRECTED       0x204u
#define FLW_CNT_FAILED          0x208u
#define FLW_CNT_NO_DATA         0x20Cu
#define FLW_CNT_LOST            0x210u
#define FLW_CNT_FORCED          0x214u
#define FLW_DET_BUSY            0x218u
#define FLW_LDPC_BUSY           0x21Cu
#define FLW_LAST_MSE            0x220u
#define FLW_LAST_ITERS          0x224u
#define FLW_ITER_TOTAL          0x228u
#define FLW_STAT_CLEAR          0x22Cu
#define FLW_STAT_CTRL           0x230u
#define FLW_CYCLES              0x234u
#define FLW_TRAIN_PASSES        0x238u
#define FLW_TRAIN_SKIPPED       0x23Cu
#define FLW_WR_LAST             0x240u
#define FLW_CNT_WRITTEN         0x244u
#define FLW_CNT_AVG_MERGED      0x248u
#define FLW_CNT_AVG_UNMERGED    0x24Cu
#define FLW_SERVO_CFG           0x300u
#define FLW_SERVO_TRACK         0x304u
#define FLW_SERVO_WEDGE         0x308u
#define FLW_SERVO_BURST(b)      (0x30Cu + 4u * (b))
#define FLW_SERVO_PES           0x31Cu
#define FLW_SERVO_STATUS        0x320u

/* CTRL */
#define FLW_CTRL_ZONE_MASK      0x00000007u
#define FLW_CTRL_LMS_EN         (1u << 8)
#define FLW_CTRL_TA_EN          (1u << 9)

/* BANK_SWITCH */
#define FLW_BANK_EQ             (1u << 0)
#define FLW_BANK_TARGET         (1u << 1)
#define FLW_BANK_PRED           (1u << 2)
#define FLW_BANK_LIMIT          (1u << 3)

/* IRQ_STATUS and IRQ_ENABLE */
#define FLW_IRQ_DONE            (1u << 0)
#define FLW_IRQ_FAILED          (1u << 1)
#define FLW_IRQ_NO_SYNC         (1u << 2)
#define FLW_IRQ_OVERRUN         (1u << 3)
#define FLW_IRQ_LOST            (1u << 4)
#define FLW_IRQ_WRITE           (1u << 5)
#define FLW_IRQ_ITR             (1u << 6)
#define FLW_IRQ_SERVO           (1u << 7)
#define FLW_IRQ_TA              (1u << 8)
#define FLW_IRQ_FORCED          (1u << 9)
#define FLW_IRQ_BANK            (1u << 10)
#define FLW_IRQ_AVG             (1u << 11)

/* STATUS */
#define FLW_STATUS_ITR_ERROR    (1u << 0)
#define FLW_STATUS_READ_BUSY    (1u << 1)
#define FLW_STATUS_WRITE_BUSY   (1u << 2)
#define FLW_STATUS_DEPTH_SHIFT  4
#define FLW_STATUS_DEPTH_MASK   0x000000F0u

/* STAT_CLEAR and STAT_CTRL */
#define FLW_STAT_CLEAR_ALL      (1u << 0)
#define FLW_STAT_CTRL_COUNT     (1u << 0)

/* SYNC_CFG */
#define FLW_SYNC_THRESHOLD_MASK 0x0000000Fu
#define FLW_SYNC_RESYNC_SHIFT   8
#define FLW_SYNC_RESYNC_MASK    0x00000F00u
#define FLW_SYNC_BACKWARD_SHIFT 16
#define FLW_SYNC_BACKWARD_MASK  0x00FF0000u
#define FLW_SYNC_FORWARD_SHIFT  24
#define FLW_SYNC_FORWARD_MASK   0xFF000000u

/* EQ_CFG */
#define FLW_EQ_TAP_STEP_MASK    0x0000000Fu
#define FLW_EQ_TARGET_STEP_SHIFT 4
#define FLW_EQ_TARGET_STEP_MASK 0x000000F0u

/* DET_CFG */
#define FLW_DET_EXT_SCALE_MASK  0x000000FFu
#define FLW_DET_AP_SCALE_SHIFT  8
#define FLW_DET_AP_SCALE_MASK   0x00003F00u
#define FLW_DET_K_DEC_SHIFT     16
#define FLW_DET_K_DEC_MASK      0x000F0000u

/* TRAIN_CTRL */
#define FLW_TRAIN_EN            (1u << 0)
#define FLW_TRAIN_TAP_STEP_SHIFT 4
#define FLW_TRAIN_TAP_STEP_MASK 0x000000F0u
#define FLW_TRAIN_VAR_STEP_SHIFT 8
#define FLW_TRAIN_VAR_STEP_MASK 0x00000F00u
#define FLW_TRAIN_ROWS_SHIFT    16
#define FLW_TRAIN_ROWS_MASK     0x00FF0000u

/* LDPC_CFG */
#define FLW_LDPC_ALPHA_MASK     0x00000007u

/* ZONE_FREQ */
#define FLW_ZONE_FREQ_MASK      0x00FFFFFFu

/* ZONE_CTRL */
#define FLW_ZONE_CTLE_MASK      0x0000000Fu
#define FLW_ZONE_LAST_PASS_SHIFT 8
#define FLW_ZONE_LAST_PASS_MASK 0x0000FF00u
#define FLW_ZONE_RELEASE_SHIFT  16
#define FLW_ZONE_RELEASE_MASK   0x00FF0000u

/* LIMIT_SHADOW and LIMIT_ACTIVE */
#define FLW_LIMIT_PASSES_MASK   0x0000000Fu
#define FLW_LIMIT_ROUND_SHIFT   8
#define FLW_LIMIT_ROUND_MASK    0x00003F00u
#define FLW_LIMIT_TOTAL_SHIFT   16
#define FLW_LIMIT_TOTAL_MASK    0x007F0000u

/* AVG_CTRL */
#define FLW_AVG_EN              (1u << 0)
#define FLW_AVG_CLEAR           (1u << 1)
#define FLW_AVG_SIGN_LIMIT_SHIFT 8
#define FLW_AVG_SIGN_LIMIT_MASK 0x0000FF00u

/* AVG_LBA_HI */
#define FLW_AVG_LBA_HI_MASK     0x0000FFFFu

/* AVG_STATUS */
#define FLW_AVG_HELD            (1u << 0)
#define FLW_AVG_BUSY            (1u << 1)
#define FLW_AVG_READS_SHIFT     4
#define FLW_AVG_READS_MASK      0x000001F0u
#define FLW_AVG_REJECTED_SHIFT  16
#define FLW_AVG_REJECTED_MASK   0x00FF0000u
#define FLW_AVG_OUTCOME_SHIFT   24
#define FLW_AVG_OUTCOME_MASK    0x0F000000u

/* AVG_STATUS outcome codes */
#define FLW_AVG_NONE            0u
#define FLW_AVG_MERGED          1u
#define FLW_AVG_NO_SYNC         2u
#define FLW_AVG_SLIP            3u
#define FLW_AVG_ITR_ERROR       4u
#define FLW_AVG_TRUNCATED       5u
#define FLW_AVG_EQ_SET          6u
#define FLW_AVG_LAST_PASS       7u
#define FLW_AVG_NO_ACC          8u
#define FLW_AVG_READS_FULL      9u

/* LAST_ITERS */
#define FLW_LAST_ITERS_ITER_MASK 0x0000007Fu
#define FLW_LAST_ITERS_PASS_SHIFT 8
#define FLW_LAST_ITERS_PASS_MASK 0x00000700u

/* WR_LAST */
#define FLW_WR_LAST_TAG_MASK    0x000000FFu
#define FLW_WR_LAST_CODE_SHIFT  8
#define FLW_WR_LAST_CODE_MASK   0x00000700u

/* SERVO_STATUS */
#define FLW_SERVO_VALID         (1u << 0)
#define FLW_SERVO_AM_MISSED     (1u << 1)
#define FLW_SERVO_COUNT_SHIFT   16
#define FLW_SERVO_COUNT_MASK    0xFFFF0000u

/* Sector status word, TUSER[71:8] of the last beat */
#define FLW_ST_RESULT_MASK      0x3ull
#define FLW_ST_RESULT_CLEAN     0x0ull
#define FLW_ST_RESULT_CORRECTED 0x1ull
#define FLW_ST_RESULT_FAILED    0x2ull
#define FLW_ST_RESULT_NO_DATA   0x3ull
#define FLW_ST_CRC_OK           (1ull << 2)
#define FLW_ST_SYNDROME_ZERO    (1ull << 3)
#define FLW_ST_ITER_SHIFT       4
#define FLW_ST_ITER_MASK        (0x7Full << 4)
#define FLW_ST_PASS_SHIFT       11
#define FLW_ST_PASS_MASK        (0x7ull << 11)
#define FLW_ST_SM1_MISSED       (1ull << 14)
#define FLW_ST_NO_SYNC          (1ull << 15)
#define FLW_ST_TRUNCATED        (1ull << 16)
#define FLW_ST_OVERRUN          (1ull << 17)
#define FLW_ST_FORCED           (1ull << 18)
#define FLW_ST_CYCLE_SLIP       (1ull << 19)
#define FLW_ST_TA               (1ull << 20)
#define FLW_ST_ITR_ERROR        (1ull << 21)
#define FLW_ST_SPLIT            (1ull << 22)
#define FLW_ST_LOST_BEFORE      (1ull << 23)
#define FLW_ST_ERASE_START_SHIFT 24
#define FLW_ST_ERASE_LEN_SHIFT  40
#define FLW_ST_CHANGED_SHIFT    56

/* Write status codes */
#define FLW_WST_OK              0u
#define FLW_WST_UNDERRUN        1u
#define FLW_WST_SHORT           2u
#define FLW_WST_LONG            3u
#define FLW_WST_DISCARDED       4u
#define FLW_WST_GATE_DROP       5u

#endif
