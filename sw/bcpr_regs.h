/* Balikpapan-CPR register, table and capture map */
#ifndef BCPR_REGS_H
#define BCPR_REGS_H

/* REGISTER OFFSETS */
#define BCPR_ID             0x00u
#define BCPR_CTRL           0x04u
#define BCPR_WINDOW         0x08u
#define BCPR_COMMIT         0x0Cu
#define BCPR_STATUS         0x10u
#define BCPR_EVENTS         0x14u
#define BCPR_IRQ_EN         0x18u
#define BCPR_CAPTURE        0x1Cu
#define BCPR_SEG_IN         0x20u
#define BCPR_SEG_OUT        0x24u
#define BCPR_ACTIVE_CTRL    0x28u
#define BCPR_ACTIVE_WINDOW  0x2Cu

/* RESET VALUES */
#define BCPR_ID_VALUE       0x42500100u
#define BCPR_CTRL_RESET     0x0000003Fu
#define BCPR_WINDOW_RESET   0x05A00130u

/* CTRL and ACTIVE_CTRL */
#define BCPR_CTRL_S1_EN_SHIFT   0
#define BCPR_CTRL_S1_EN_MASK    0x00000001u
#define BCPR_CTRL_S2_EN_SHIFT   1
#define BCPR_CTRL_S2_EN_MASK    0x00000002u
#define BCPR_CTRL_NSUB_SHIFT    2
#define BCPR_CTRL_NSUB_MASK     0x0000000Cu /* active subcarriers - 1 */
#define BCPR_CTRL_P32_SHIFT     4
#define BCPR_CTRL_P32_MASK      0x00000010u /* P = 32 when set, 16 when clear */
#define BCPR_CTRL_ND5_SHIFT     5
#define BCPR_CTRL_ND5_MASK      0x00000020u /* N_d = 5 when set, 3 when clear */

/* WINDOW and ACTIVE_WINDOW */
#define BCPR_WINDOW_START_SHIFT  0
#define BCPR_WINDOW_START_MASK   0x000007FFu
#define BCPR_WINDOW_LENGTH_SHIFT 16
#define BCPR_WINDOW_LENGTH_MASK  0x07FF0000u
#define BCPR_WINDOW_LENGTH_MIN   4u
#define BCPR_WINDOW_LENGTH_MAX   1548u
#define BCPR_WINDOW_LENGTH_STEP  4u
#define BCPR_SEGMENT_SYMBOLS     2048u
#define BCPR_WINDOW_VALUE(start, length) \
  ((((unsigned)(length) << BCPR_WINDOW_LENGTH_SHIFT) & BCPR_WINDOW_LENGTH_MASK) | \
   ((unsigned)(start) & BCPR_WINDOW_START_MASK))

/* COMMIT */
#define BCPR_COMMIT_REQUEST_MASK 0x00000001u
#define BCPR_COMMIT_SWAP_MASK    0x00000002u

/* STATUS */
#define BCPR_STATUS_SWAP_PENDING_MASK   0x00000001u
#define BCPR_STATUS_SHADOW_BUSY_MASK    0x00000002u
#define BCPR_STATUS_ACTIVE_BANK_MASK    0x00000004u
#define BCPR_STATUS_ACTIVE_BANK_SHIFT   2
#define BCPR_STATUS_BANK_VALID_MASK     0x00000008u
#define BCPR_STATUS_CAPTURE_ARMED_MASK  0x00000010u
#define BCPR_STATUS_CAPTURE_BUSY_MASK   0x00000020u
#define BCPR_STATUS_COMMIT_PENDING_MASK 0x00000040u

/* EVENTS and IRQ_EN, write one to clear an event */
#define BCPR_EV_FRAME_SHORT_MASK    0x00000001u
#define BCPR_EV_FRAME_ORPHAN_MASK   0x00000002u
#define BCPR_EV_WINDOW_ILLEGAL_MASK 0x00000004u
#define BCPR_EV_INT_SAT_MASK        0x00000008u
#define BCPR_EV_EST_ZERO_MASK       0x00000010u
#define BCPR_EV_CAPTURE_DONE_MASK   0x00000020u
#define BCPR_EV_BANK_INVALID_MASK   0x00000040u
#define BCPR_EV_ALL_MASK            0x0000007Fu

/* CAPTURE */
#define BCPR_CAPTURE_ARM_MASK 0x00000001u

/* TABLES, shadow bank only */
#define BCPR_C_TABLE_BASE 0x10000u
#define BCPR_D_TABLE_BASE 0x20000u
#define BCPR_P_TABLE_BASE 0x30000u

/* C word: row 1 to 1,023 is bin k = row, row 0 holds c0 and c1024 */
#define BCPR_C_ROWS       1024u
#define BCPR_C_INDEX(row, s, t) (((unsigned)(row) << 4) | ((unsigned)(s) << 2) | (unsigned)(t))
#define BCPR_C_ADDR(row, s, t)  (BCPR_C_TABLE_BASE + 4u * BCPR_C_INDEX(row, s, t))
#define BCPR_C_REAL_SHIFT 0  /* c0 in row 0 */
#define BCPR_C_REAL_MASK  0x0000FFFFu
#define BCPR_C_IMAG_SHIFT 16 /* c1024 in row 0 */
#define BCPR_C_IMAG_MASK  0xFFFF0000u
#define BCPR_C_FRAC_BITS  7

/* D word: row r = l + P/2, slot j + 2 for pilot lag j, slots 5 to 7 unmapped */
#define BCPR_D_SLOTS      5u
#define BCPR_D_INDEX(r, c, c2, slot) \
  (((unsigned)(r) << 9) | ((unsigned)(c) << 6) | ((unsigned)(c2) << 3) | (unsigned)(slot))
#define BCPR_D_ADDR(r, c, c2, slot) (BCPR_D_TABLE_BASE + 4u * BCPR_D_INDEX(r, c, c2, slot))
#define BCPR_D_TAP_MASK   0x0000FFFFu
#define BCPR_D_FRAC_BITS  14

/* Pilot word: bits 2c and 2c + 1 are bI and bQ of component c */
#define BCPR_P_ENTRIES    256u
#define BCPR_P_ADDR(entry) (BCPR_P_TABLE_BASE + 4u * (unsigned)(entry))
#define BCPR_P_SYMBOLS_MASK 0x0000FFFFu
#define BCPR_P_BI_SHIFT(c)  (2 * (c))
#define BCPR_P_BQ_SHIFT(c)  (2 * (c) + 1)

/* TRAINING CAPTURE, read only while neither armed nor busy */
#define BCPR_CAP_INT_BASE 0x40000u
#define BCPR_CAP_EST_BASE 0x48000u

/* Intensity word 2k + j holds I16[k][2j] low and I16[k][2j + 1] high */
#define BCPR_CAP_INT_WORDS 4096u
#define BCPR_CAP_INT_ADDR(k, j) (BCPR_CAP_INT_BASE + 4u * (2u * (unsigned)(k) + (unsigned)(j)))
#define BCPR_CAP_INT_LOW_MASK   0x0000FFFFu
#define BCPR_CAP_INT_HIGH_SHIFT 16

/* Estimate word 8n + c holds v[n][c], real low and imaginary high, each sign-extended */
#define BCPR_CAP_EST_WORDS 1024u
#define BCPR_CAP_EST_ADDR(n, c) (BCPR_CAP_EST_BASE + 4u * (8u * (unsigned)(n) + (unsigned)(c)))
#define BCPR_CAP_EST_REAL_MASK  0x0000FFFFu
#define BCPR_CAP_EST_IMAG_SHIFT 16

#endif /* BCPR_REGS_H */
