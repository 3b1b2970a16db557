/* ========================================================================== */
/* bk_dtof_regs.h : Brisket-dToF registers and record fields                   */
/* ========================================================================== */

#ifndef BK_DTOF_REGS_H
#define BK_DTOF_REGS_H

#include <stdint.h>

/* ========================================================================== */
/* Field access                                                               */
/* ========================================================================== */

/* Mask macros are right-aligned, so a field is (word >> SHIFT) & MASK. */
#define BK_FIELD_GET(word, name)     (((word) >> name##_SHIFT) & name##_MASK)
#define BK_FIELD_PREP(name, value)   (((uint32_t)(value) & name##_MASK) << name##_SHIFT)

/* ========================================================================== */
/* Live registers                                                             */
/* ========================================================================== */

#define BK_REG_ID                    0x000u
#define BK_REG_CTRL                  0x004u
#define BK_REG_STATUS                0x008u
#define BK_REG_IRQ_RAW               0x00Cu
#define BK_REG_IRQ_EN                0x010u
#define BK_REG_IRQ_STATUS            0x014u
#define BK_REG_DITHER                0x018u
#define BK_REG_LASER_IDLE            0x020u
#define BK_REG_OVERRUNS              0x024u
#define BK_REG_COL_DROPS             0x028u
#define BK_REG_COL_DONE              0x02Cu
#define BK_REG_CNT_SEL               0x030u
#define BK_REG_CNT_OFFERED           0x034u
#define BK_REG_CNT_ACCEPTED          0x038u
#define BK_REG_CNT_TRUNC             0x03Cu
#define BK_REG_CNT_NOTKEPT           0x040u
#define BK_REG_CNT_ORDER             0x044u
#define BK_REG_CNT_PORT              0x048u
#define BK_REG_CNT_CLEAR             0x04Cu
#define BK_REG_XT_CAL                0x050u
#define BK_REG_XT_WSEL               0x054u
#define BK_REG_XT_WDATA              0x058u
#define BK_REG_REC_ERRS              0x05Cu
#define BK_REG_PASS_MIN              0x060u

#define BK_ID_VALUE                  0x424B0100u

/* CTRL, write one to act */
#define BK_CTRL_ENABLE               (1u << 0)
#define BK_CTRL_STOP                 (1u << 1)
#define BK_CTRL_ABORT                (1u << 2)
#define BK_CTRL_COMMIT               (1u << 3)
#define BK_CTRL_CAL                  (1u << 4)

/* STATUS */
#define BK_STATUS_SEQ_SHIFT          0u
#define BK_STATUS_SEQ_MASK           0x7u
#define BK_STATUS_BANKS_SHIFT        4u
#define BK_STATUS_BANKS_MASK         0x3u
#define BK_STATUS_CTX_USED_SHIFT     8u
#define BK_STATUS_CTX_USED_MASK      0xFu
#define BK_STATUS_CTX_CUR_SHIFT      12u
#define BK_STATUS_CTX_CUR_MASK       0x3u
#define BK_STATUS_INIT_DONE          (1u << 16)
#define BK_STATUS_XT_CALIBRATED      (1u << 17)
#define BK_STATUS_CAL_RUNNING        (1u << 18)

/* sequencer states in STATUS */
#define BK_SEQ_INIT                  0u
#define BK_SEQ_IDLE                  1u
#define BK_SEQ_RUN                   2u
#define BK_SEQ_STOPPING              3u
#define BK_SEQ_ABORTING              4u

/* IRQ_RAW, IRQ_EN and IRQ_STATUS */
#define BK_IRQ_COL_READY             (1u << 0)
#define BK_IRQ_COL_DROP              (1u << 1)
#define BK_IRQ_OVERRUN               (1u << 2)
#define BK_IRQ_STOPPED               (1u << 3)
#define BK_IRQ_PORT_ERR              (1u << 4)
#define BK_IRQ_COMMIT                (1u << 5)
#define BK_IRQ_REC_ERR               (1u << 6)
#define BK_IRQ_CAL_DONE              (1u << 7)
#define BK_IRQ_COMMIT_ERR            (1u << 8)
#define BK_IRQ_ALL                   0x1FFu

/* DITHER */
#define BK_DITHER_EN                 (1u << 0)
#define BK_DITHER_SEED_SHIFT         16u
#define BK_DITHER_SEED_MASK          0xFFFFu

/* CNT_SEL and CNT_CLEAR */
#define BK_CNT_SEL_SHIFT             0u
#define BK_CNT_SEL_MASK              0x3Fu
#define BK_CNT_SEL_REF               32u
#define BK_CNT_CLEAR_ALL             (1u << 0)

/* XT_CAL, zero counts as one column */
#define BK_XT_CAL_COLS_SHIFT         0u
#define BK_XT_CAL_COLS_MASK          0xFFu

/* XT_WSEL, a write starts the fetch */
#define BK_XT_WSEL_CH_SHIFT          0u
#define BK_XT_WSEL_CH_MASK           0x1Fu
#define BK_XT_WSEL_TAP_SHIFT         8u
#define BK_XT_WSEL_TAP_MASK          0xFu

/* XT_WDATA, the weight is signed Q1.14 */
#define BK_XT_WDATA_WEIGHT_SHIFT     0u
#define BK_XT_WDATA_WEIGHT_MASK      0xFFFFu
#define BK_XT_WDATA_DONE             (1u << 31)
#define BK_XT_WDATA_WEIGHT(word)     ((int16_t)(uint16_t)((word) & BK_XT_WDATA_WEIGHT_MASK))

/* PASS_MIN, least shots of either pass that a commit accepts */
#define BK_PASS_MIN_SHIFT            0u
#define BK_PASS_MIN_MASK             0xFFFu

/* live reset values */
#define BK_RST_CTRL                  0x00000000u
#define BK_RST_IRQ_RAW               0x00000000u
#define BK_RST_IRQ_EN                0x00000000u
#define BK_RST_DITHER                0x00010000u
#define BK_RST_CNT_SEL               0x00000000u
#define BK_RST_XT_CAL                0x00000010u
#define BK_RST_XT_WSEL               0x00000000u
#define BK_RST_XT_WDATA              0x00000000u
#define BK_RST_REC_ERRS              0x00000000u

/* ========================================================================== */
/* Shadow registers                                                           */
/* ========================================================================== */

#define BK_REG_SHOTS                 0x100u
#define BK_REG_COLUMNS               0x104u
#define BK_REG_ADMIT                 0x108u
#define BK_REG_TIMING                0x10Cu
#define BK_REG_REF                   0x110u
#define BK_REG_AMBIENT               0x114u
#define BK_REG_PEAK                  0x118u
#define BK_REG_CHAN_EN               0x11Cu
#define BK_REG_XT_CTRL               0x120u
#define BK_REG_XT_STEP               0x124u
#define BK_REG_XT_ALIGN              0x128u
#define BK_REG_TMPL_C(n)             (0x140u + 4u * (uint32_t)(n))
#define BK_REG_TMPL_Z(n)             (0x160u + 4u * (uint32_t)(n))
#define BK_REG_WALK(n)               (0x180u + 4u * (uint32_t)(n))
#define BK_REG_CHAN_SKEW(n)          (0x200u + 8u * (uint32_t)(n))
#define BK_REG_CHAN_GATE(n)          (0x204u + 8u * (uint32_t)(n))

/* SHOTS */
#define BK_SHOTS_COARSE_SHIFT        0u
#define BK_SHOTS_COARSE_MASK         0xFFFu
#define BK_SHOTS_ZOOM_SHIFT          16u
#define BK_SHOTS_ZOOM_MASK           0xFFFu

/* COLUMNS */
#define BK_COLUMNS_COUNT_SHIFT       0u
#define BK_COLUMNS_COUNT_MASK        0x7Fu

/* ADMIT */
#define BK_ADMIT_G_SHIFT             0u
#define BK_ADMIT_G_MASK              0x7u
#define BK_ADMIT_QUANTUM_SHIFT       8u
#define BK_ADMIT_QUANTUM_MASK        0xFu

/* TIMING */
#define BK_TIMING_HIST_START_SHIFT   0u
#define BK_TIMING_HIST_START_MASK    0x3FFu
#define BK_TIMING_DEAD_SHIFT         16u
#define BK_TIMING_DEAD_MASK          0x3FFu

/* REF */
#define BK_REF_START_SHIFT           0u
#define BK_REF_START_MASK            0x3FFFu
#define BK_REF_MIN_SHIFT             16u
#define BK_REF_MIN_MASK              0xFFFu
#define BK_REF_ENABLE_SHIFT          31u
#define BK_REF_ENABLE_MASK           0x1u

/* AMBIENT */
#define BK_AMBIENT_PRE_LEN_SHIFT     0u
#define BK_AMBIENT_PRE_LEN_MASK      0x7u
#define BK_AMBIENT_GUARD_SHIFT       8u
#define BK_AMBIENT_GUARD_MASK        0x3Fu
#define BK_AMBIENT_FLOOR_SHIFT       16u
#define BK_AMBIENT_FLOOR_MASK        0xFFFu

/* PEAK */
#define BK_PEAK_K_SHIFT              0u
#define BK_PEAK_K_MASK               0xFFu
#define BK_PEAK_RADIUS_SHIFT         8u
#define BK_PEAK_RADIUS_MASK          0xFu
#define BK_PEAK_ZRADIUS_SHIFT        12u
#define BK_PEAK_ZRADIUS_MASK         0xFu

/* XT_CTRL */
#define BK_XT_CTRL_RANGE_SHIFT       0u
#define BK_XT_CTRL_RANGE_MASK        0x3Fu
#define BK_XT_CTRL_ADAPT_SHIFT       8u
#define BK_XT_CTRL_ADAPT_MASK        0x1u
#define BK_XT_CTRL_HOLD_SHIFT        16u
#define BK_XT_CTRL_HOLD_MASK         0xFu
#define BK_XT_CTRL_DT_GAIN_SHIFT     24u
#define BK_XT_CTRL_DT_GAIN_MASK      0xFFu

/* XT_STEP */
#define BK_XT_STEP_MU_SHIFT          0u
#define BK_XT_STEP_MU_MASK           0xFFFFu
#define BK_XT_STEP_EPS_SHIFT         16u
#define BK_XT_STEP_EPS_MASK          0xFFFFu

/* XT_ALIGN */
#define BK_XT_ALIGN_SHIFT            0u
#define BK_XT_ALIGN_MASK             0x3Fu

/* TMPL_C n and TMPL_Z n, signed Q2.14 taps 2n and 2n+1 */
#define BK_TMPL_WORDS                8u
#define BK_TMPL_TAPS                 16u
#define BK_TMPL_CENTER               7u
#define BK_TMPL_EVEN_SHIFT           0u
#define BK_TMPL_EVEN_MASK            0xFFFFu
#define BK_TMPL_ODD_SHIFT            16u
#define BK_TMPL_ODD_MASK             0xFFFFu

/* WALK n, signed entries 2n and 2n+1 in 1/16 TDC LSB */
#define BK_WALK_WORDS                8u
#define BK_WALK_ENTRIES              16u
#define BK_WALK_EVEN_SHIFT           0u
#define BK_WALK_EVEN_MASK            0xFFFFu
#define BK_WALK_ODD_SHIFT            16u
#define BK_WALK_ODD_MASK             0xFFFFu

/* signed 16-bit field of a register word */
#define BK_FIELD_GET_S16(word, name) ((int16_t)(uint16_t)BK_FIELD_GET(word, name))

/* CHn_SKEW and CHn_GATE */
#define BK_CHAN_SKEW_SHIFT           0u
#define BK_CHAN_SKEW_MASK            0x3FFu
#define BK_CHAN_OFFSET_SHIFT         16u
#define BK_CHAN_OFFSET_MASK          0xFFFFu
#define BK_CHAN_GATE_START_SHIFT     0u
#define BK_CHAN_GATE_START_MASK      0x3FFu
#define BK_CHAN_GATE_END_SHIFT       16u
#define BK_CHAN_GATE_END_MASK        0x3FFu

/* shadow reset values, the context in use after reset */
#define BK_RST_SHOTS                 0x00800080u
#define BK_RST_COLUMNS               0x00000001u
#define BK_RST_ADMIT                 0x00000104u
#define BK_RST_TIMING                0x02000200u
#define BK_RST_REF                   0x80040300u
#define BK_RST_AMBIENT               0x00080006u
#define BK_RST_PEAK                  0x00004250u
#define BK_RST_CHAN_EN               0xFFFFFFFFu
#define BK_RST_CHAN_SKEW             0x00000000u
#define BK_RST_CHAN_GATE             0x02BF0000u
#define BK_RST_XT_CTRL               0x08040120u
#define BK_RST_XT_STEP               0x01002000u
#define BK_RST_XT_ALIGN              0x00000020u
#define BK_RST_WALK                  0x00000000u

/* template words after reset, words not listed are zero */
#define BK_RST_TMPL_C3               0x40002000u
#define BK_RST_TMPL_C4               0x00002000u
#define BK_RST_TMPL_Z2               0x20000000u
#define BK_RST_TMPL_Z3               0x40004000u
#define BK_RST_TMPL_Z4               0x20004000u

/* limits applied when a commit copies the shadow set */
#define BK_SHOTS_MAX                 4095u
#define BK_COLUMNS_MAX               64u
#define BK_G_MAX                     4u
#define BK_QUANTUM_MAX               15u
#define BK_DEAD_MAX                  512u
#define BK_PRE_LEN_MAX               6u
#define BK_RADIUS_MAX                15u
#define BK_ZRADIUS_MAX               15u
#define BK_RANGE_BIN_MAX             703u
#define BK_XT_RANGE_MAX              32u
#define BK_XT_MU_MIN                 1u
#define BK_XT_MU_MAX                 0xFFF0u

/* ========================================================================== */
/* Record beats                                                               */
/* ========================================================================== */

#define BK_REC_KIND_SHIFT            62u
#define BK_REC_KIND_MASK             0x3u
#define BK_REC_KIND_ECHO             0x1u
#define BK_REC_KIND_HEADER           0x2u
#define BK_REC_BEATS_MAX             129u

#define BK_REC_KIND(beat) \
  ((uint32_t)(((uint64_t)(beat) >> BK_REC_KIND_SHIFT) & BK_REC_KIND_MASK))
#define BK_REC_IS_HEADER(beat)       (BK_REC_KIND(beat) == BK_REC_KIND_HEADER)
#define BK_REC_IS_ECHO(beat)         (BK_REC_KIND(beat) == BK_REC_KIND_ECHO)

/* header beat */
#define BK_HDR_COLUMN_SHIFT          56u
#define BK_HDR_COLUMN_MASK           0x3Fu
#define BK_HDR_COUNT_SHIFT           48u
#define BK_HDR_COUNT_MASK            0xFFu
#define BK_HDR_SEQ_SHIFT             32u
#define BK_HDR_SEQ_MASK              0xFFFFu
#define BK_HDR_OVERRUN_SHIFT         1u
#define BK_HDR_OVERRUN_MASK          0x1u
#define BK_HDR_NO_REF_SHIFT          0u
#define BK_HDR_NO_REF_MASK           0x1u

/* echo beat */
#define BK_ECHO_CHANNEL_SHIFT        57u
#define BK_ECHO_CHANNEL_MASK         0x1Fu
#define BK_ECHO_INDEX_SHIFT          55u
#define BK_ECHO_INDEX_MASK           0x3u
#define BK_ECHO_DOUBLE_TALK_SHIFT    54u
#define BK_ECHO_DOUBLE_TALK_MASK     0x1u
#define BK_ECHO_NO_REF_SHIFT         53u
#define BK_ECHO_NO_REF_MASK          0x1u
#define BK_ECHO_SATURATED_SHIFT      52u
#define BK_ECHO_SATURATED_MASK       0x1u
#define BK_ECHO_COARSE_ONLY_SHIFT    51u
#define BK_ECHO_COARSE_ONLY_MASK     0x1u
#define BK_ECHO_RANGE_SHIFT          32u
#define BK_ECHO_RANGE_MASK           0x7FFFFu
#define BK_ECHO_RANGE_SIGN           0x40000u
#define BK_ECHO_INTENSITY_SHIFT      16u
#define BK_ECHO_INTENSITY_MASK       0xFFFFu
#define BK_ECHO_CONFIDENCE_SHIFT     8u
#define BK_ECHO_CONFIDENCE_MASK      0xFFu

/* 64-bit beat field, as an unsigned 32-bit value */
#define BK_REC_GET(beat, name)       ((uint32_t)(((uint64_t)(beat) >> name##_SHIFT) & name##_MASK))

/* Echo time of flight in 1/16 TDC LSB, sign-extended. */
#define BK_ECHO_RANGE(beat) \
  ((int32_t)(BK_REC_GET(beat, BK_ECHO_RANGE) ^ BK_ECHO_RANGE_SIGN) - (int32_t)BK_ECHO_RANGE_SIGN)

/* ==========================================================================
 * Host-attached variant: DMA rings and histogram export (0x300 to 0x3FF)
 * ========================================================================== */

#define BK_REG_DMA_CTRL              0x300u
#define BK_REG_DMA_STATUS            0x304u
#define BK_REG_DMA_IRQ_RAW           0x308u
#define BK_REG_DMA_IRQ_EN            0x30Cu
#define BK_REG_DMA_IRQ_STATUS        0x310u
#define BK_REG_REC_DROPS             0x314u
#define BK_REG_EXP_DROPS             0x318u
#define BK_REG_EXP_MASK              0x31Cu
#define BK_REG_REC_BASE              0x320u
#define BK_REG_REC_SIZE              0x324u
#define BK_REG_REC_HEAD              0x328u
#define BK_REG_REC_TAIL              0x32Cu
#define BK_REG_EXP_BASE              0x330u
#define BK_REG_EXP_SIZE              0x334u
#define BK_REG_EXP_HEAD              0x338u
#define BK_REG_EXP_TAIL              0x33Cu
#define BK_REG_REC_DESCS             0x340u
#define BK_REG_EXP_DESCS             0x344u

/* DMA_CTRL */
#define BK_DMA_CTRL_REC_RUN          (1u << 0)
#define BK_DMA_CTRL_EXP_RUN          (1u << 1)
#define BK_DMA_CTRL_REC_RESTART      (1u << 8)
#define BK_DMA_CTRL_EXP_RESTART      (1u << 9)

/* DMA_STATUS */
#define BK_DMA_STATUS_REC_BUSY       (1u << 0)
#define BK_DMA_STATUS_REC_HALTED     (1u << 1)
#define BK_DMA_STATUS_REC_SRC_SHIFT  2u
#define BK_DMA_STATUS_REC_RESP_SHIFT 5u
#define BK_DMA_STATUS_EXP_BUSY       (1u << 8)
#define BK_DMA_STATUS_EXP_HALTED     (1u << 9)
#define BK_DMA_STATUS_EXP_SRC_SHIFT  10u
#define BK_DMA_STATUS_EXP_RESP_SHIFT 13u
#define BK_DMA_STATUS_SRC_MASK       0x7u
#define BK_DMA_STATUS_RESP_MASK      0x3u

/* DMA_STATUS error source codes */
#define BK_DMA_ERR_NONE              0u
#define BK_DMA_ERR_DESC_READ         1u
#define BK_DMA_ERR_DATA_WRITE        2u
#define BK_DMA_ERR_WRITE_BACK        3u
#define BK_DMA_ERR_USED_DESC         4u
#define BK_DMA_ERR_PAST_TOP          5u  /* buffer ends above 2^32 */

/* DMA interrupt bits */
#define BK_DMA_IRQ_REC_DONE          (1u << 0)
#define BK_DMA_IRQ_REC_DROP          (1u << 1)
#define BK_DMA_IRQ_REC_ERR           (1u << 2)
#define BK_DMA_IRQ_EXP_DONE          (1u << 4)
#define BK_DMA_IRQ_EXP_DROP          (1u << 5)
#define BK_DMA_IRQ_EXP_ERR           (1u << 6)

/*
 * descriptor: 16 bytes, word 0 buffer address, word 1 length then status.
 * The buffer is [address & ~7, (address & ~7) + (length & ~7)). An end
 * above 2^32 halts the ring with BK_DMA_ERR_PAST_TOP, an end of exactly
 * 2^32 is legal. The ring itself must end at or below 2^32, because
 * descriptor addresses wrap without an error.
 */
#define BK_DESC_BYTES                16u
#define BK_DESC_DONE                 (1ull << 63)
#define BK_DESC_SHORT                (1ull << 62)
#define BK_DESC_KIND_EXPORT          (1ull << 61)
#define BK_DESC_CHANNEL_SHIFT        40u
#define BK_DESC_CHANNEL_MASK         0x1Fu
#define BK_DESC_COLUMN_SHIFT         32u
#define BK_DESC_COLUMN_MASK          0x3Fu
#define BK_DESC_SEQUENCE_SHIFT       16u
#define BK_DESC_SEQUENCE_MASK        0xFFFFu
#define BK_DESC_BEATS_MASK           0xFFFFu
#define BK_EXPORT_BEATS              416u

#endif /* BK_DTOF_REGS_H */
