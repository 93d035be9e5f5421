/* Dispersion compensator and adaptive equalizer register, table and tap map */
#ifndef BCEQ_REGS_H
#define BCEQ_REGS_H

/* REGISTER OFFSETS */
#define BCEQ_ID               0x000u
#define BCEQ_CTRL             0x004u
#define BCEQ_WINDOW           0x008u
#define BCEQ_COMMIT           0x00Cu
#define BCEQ_STATUS           0x010u
#define BCEQ_EVENTS           0x014u
#define BCEQ_IRQ_EN           0x018u
#define BCEQ_TAP_CTRL         0x01Cu
#define BCEQ_ERROR_POWER      0x020u
#define BCEQ_EPOW_THRESHOLD   0x024u
#define BCEQ_SEG_IN           0x028u
#define BCEQ_SEG_OUT          0x02Cu
#define BCEQ_ORPHANS          0x030u
#define BCEQ_SNAPSHOT_SEGMENT 0x034u
#define BCEQ_LOAD_SEGMENT     0x038u
#define BCEQ_ACTIVE_CTRL      0x03Cu
#define BCEQ_ACTIVE_WINDOW    0x040u
#define BCEQ_GUARD            0x044u /* shadow bank */
#define BCEQ_RING_COUNT       0x048u /* shadow bank */
#define BCEQ_CMA_RADIUS       0x04Cu /* shadow bank */
#define BCEQ_ACTIVE_GUARD     0x050u

/* RESET VALUES */
#define BCEQ_ID_VALUE             0x42450100u
#define BCEQ_CTRL_RESET           0x00000000u
#define BCEQ_WINDOW_RESET         0x03780044u
#define BCEQ_EPOW_THRESHOLD_RESET 0xFFFFFFFFu

/* CTRL and ACTIVE_CTRL */
#define BCEQ_CTRL_CD_EN_SHIFT    0
#define BCEQ_CTRL_CD_EN_MASK     0x00000001u
#define BCEQ_CTRL_EQ_EN_SHIFT    1
#define BCEQ_CTRL_EQ_EN_MASK     0x00000002u
#define BCEQ_CTRL_RDE_SHIFT      2
#define BCEQ_CTRL_RDE_MASK       0x00000004u /* RDE when set, CMA when clear */
#define BCEQ_CTRL_FREEZE_SHIFT   3
#define BCEQ_CTRL_FREEZE_MASK    0x00000008u
#define BCEQ_CTRL_STEP_CMA_SHIFT 4
#define BCEQ_CTRL_STEP_CMA_MASK  0x000001F0u /* update divided by 2^k */
#define BCEQ_CTRL_STEP_RDE_SHIFT 9
#define BCEQ_CTRL_STEP_RDE_MASK  0x00003E00u
#define BCEQ_CTRL_VALUE(cd_en, eq_en, rde, freeze, step_cma, step_rde) \
  (((unsigned)(cd_en) & 1u) | (((unsigned)(eq_en) & 1u) << BCEQ_CTRL_EQ_EN_SHIFT) | \
   (((unsigned)(rde) & 1u) << BCEQ_CTRL_RDE_SHIFT) | \
   (((unsigned)(freeze) & 1u) << BCEQ_CTRL_FREEZE_SHIFT) | \
   (((unsigned)(step_cma) << BCEQ_CTRL_STEP_CMA_SHIFT) & BCEQ_CTRL_STEP_CMA_MASK) | \
   (((unsigned)(step_rde) << BCEQ_CTRL_STEP_RDE_SHIFT) & BCEQ_CTRL_STEP_RDE_MASK))

/* WINDOW and ACTIVE_WINDOW, start s and length W in symbols */
#define BCEQ_WINDOW_START_SHIFT  0
#define BCEQ_WINDOW_START_MASK   0x000003FFu
#define BCEQ_WINDOW_LENGTH_SHIFT 16
#define BCEQ_WINDOW_LENGTH_MASK  0x07FF0000u
#define BCEQ_WINDOW_LENGTH_MIN   4u
#define BCEQ_WINDOW_LENGTH_MAX   1024u /* and a multiple of the build's lanes */
#define BCEQ_WINDOW_START_MIN    3u
#define BCEQ_WINDOW_END_MAX      1022u /* s + W */
#define BCEQ_SEGMENT_SAMPLES     2048u
#define BCEQ_WINDOW_VALUE(start, length) \
  ((((unsigned)(length) << BCEQ_WINDOW_LENGTH_SHIFT) & BCEQ_WINDOW_LENGTH_MASK) | \
   ((unsigned)(start) & BCEQ_WINDOW_START_MASK))
/* legal against a bank's guard G: 2s - 5 >= G and 2(s + W - 1) + 5 <= 2047 - G */
#define BCEQ_WINDOW_LEGAL(start, length, guard) \
  ((2u * (unsigned)(start) >= (unsigned)(guard) + 5u) && \
   (2u * ((unsigned)(start) + (unsigned)(length)) + (unsigned)(guard) <= 2044u))

/* COMMIT */
#define BCEQ_COMMIT_REQUEST_MASK 0x00000001u
#define BCEQ_COMMIT_SWAP_MASK    0x00000002u

/* STATUS */
#define BCEQ_STATUS_COMMIT_PENDING_MASK   0x00000001u
#define BCEQ_STATUS_ACTIVE_BANK_MASK      0x00000002u
#define BCEQ_STATUS_ACTIVE_BANK_SHIFT     1
#define BCEQ_STATUS_BANK_VALID_MASK       0x00000004u
#define BCEQ_STATUS_LOAD_PENDING_MASK     0x00000008u
#define BCEQ_STATUS_SNAPSHOT_PENDING_MASK 0x00000010u
#define BCEQ_STATUS_SNAPSHOT_VALID_MASK   0x00000020u
#define BCEQ_STATUS_SHADOW_BUSY_MASK      0x00000040u
#define BCEQ_STATUS_SWAP_PENDING_MASK     0x00000080u

/* EVENTS and IRQ_EN, write one to clear an event */
#define BCEQ_EV_SEGMENT_ABORTED_MASK  0x00000001u
#define BCEQ_EV_FRAME_ORPHAN_MASK     0x00000002u
#define BCEQ_EV_WINDOW_ILLEGAL_MASK   0x00000004u
#define BCEQ_EV_TAP_SATURATED_MASK    0x00000008u
#define BCEQ_EV_ERROR_POWER_HIGH_MASK 0x00000010u
#define BCEQ_EV_SNAPSHOT_DONE_MASK    0x00000020u
#define BCEQ_EV_LOAD_DONE_MASK        0x00000040u
#define BCEQ_EV_BANK_INVALID_MASK     0x00000080u
#define BCEQ_EV_ALL_MASK              0x000000FFu

/* TAP_CTRL */
#define BCEQ_TAP_CTRL_LOAD_MASK     0x00000001u
#define BCEQ_TAP_CTRL_SNAPSHOT_MASK 0x00000002u

/* SNAPSHOT_SEGMENT and LOAD_SEGMENT, admission count modulo 256 */
#define BCEQ_SEGMENT_SEQ_MASK 0x000000FFu

/* SHADOW BANK FIELDS */
#define BCEQ_GUARD_MASK          0x000003FFu
#define BCEQ_RING_COUNT_MASK     0x0000001Fu
#define BCEQ_RING_COUNT_MAX      16u
#define BCEQ_R2_MASK             0x000FFFFFu /* radius squared or threshold, units of y^2 */

/* RING TABLE, shadow bank only: word 2j is R2[j], word 2j + 1 is TH[j] */
#define BCEQ_RING_BASE           0x100u
#define BCEQ_RINGS               16u
#define BCEQ_RING_R2_ADDR(j)     (BCEQ_RING_BASE + 8u * (unsigned)(j))
#define BCEQ_RING_TH_ADDR(j)     (BCEQ_RING_BASE + 8u * (unsigned)(j) + 4u)

/* TAP WORDS: word 22f + 2i + c, filter f = 2p + q, tap i, c = 0 for I and 1 for Q */
#define BCEQ_STAGED_BASE         0x400u /* read and write, refused while a load is pending */
#define BCEQ_SNAPSHOT_BASE       0x800u /* read only, refused until a snapshot is valid */
#define BCEQ_TAP_WORDS           88u
#define BCEQ_TAPS                11u
#define BCEQ_TAP_CENTRE          5u
#define BCEQ_FILTER_XX           0u
#define BCEQ_FILTER_XY           1u
#define BCEQ_FILTER_YX           2u
#define BCEQ_FILTER_YY           3u
#define BCEQ_TAP_INDEX(f, i, c)  (22u * (unsigned)(f) + 2u * (unsigned)(i) + (unsigned)(c))
#define BCEQ_STAGED_ADDR(f, i, c)   (BCEQ_STAGED_BASE + 4u * BCEQ_TAP_INDEX(f, i, c))
#define BCEQ_SNAPSHOT_ADDR(f, i, c) (BCEQ_SNAPSHOT_BASE + 4u * BCEQ_TAP_INDEX(f, i, c))
#define BCEQ_TAP_MASK            0x00FFFFFFu /* 24 bits, read back sign-extended */
#define BCEQ_TAP_ONE             0x00400000u /* 1.0 = 2^22 */

/* CD TABLE, shadow bank only: word k is bin k */
#define BCEQ_CD_BASE      0x2000u
#define BCEQ_CD_BINS      2048u
#define BCEQ_CD_ADDR(k)   (BCEQ_CD_BASE + 4u * (unsigned)(k))
#define BCEQ_CD_REAL_MASK 0x0000FFFFu
#define BCEQ_CD_IMAG_SHIFT 16
#define BCEQ_CD_IMAG_MASK 0xFFFF0000u
#define BCEQ_CD_ONE       16384
#define BCEQ_CD_VALUE(re, im) \
  ((((unsigned)(im) & 0xFFFFu) << BCEQ_CD_IMAG_SHIFT) | ((unsigned)(re) & 0xFFFFu))

#endif /* BCEQ_REGS_H */
