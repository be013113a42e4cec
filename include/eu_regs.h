/* =============================================================================
 * eu_regs.h : Eupen-RSP registers and descriptor layout
 * ============================================================================= */

#ifndef EU_REGS_H
#define EU_REGS_H

/* ---------------------------------------------------------------------------
 * Register offsets
 * --------------------------------------------------------------------------- */

#define EU_REG_ID            0x000u
#define EU_REG_VERSION       0x004u
#define EU_REG_CTRL          0x008u
#define EU_REG_STATUS        0x00Cu
#define EU_REG_RING_BASE_LO  0x010u
#define EU_REG_RING_BASE_HI  0x014u
#define EU_REG_RING_SIZE     0x018u
#define EU_REG_PROD_IDX      0x01Cu
#define EU_REG_CONS_IDX      0x020u
#define EU_REG_IRQ_STATUS    0x024u
#define EU_REG_IRQ_ENABLE    0x028u
#define EU_REG_ERR_ADDR_LO   0x02Cu
#define EU_REG_ERR_ADDR_HI   0x030u
#define EU_REG_ERR_INFO      0x034u
#define EU_REG_JOB_COUNT     0x038u
#define EU_REG_DESC_SIZE     0x03Cu
#define EU_REG_PERF_SAMPLES  0x040u
#define EU_REG_PERF_SPAN     0x044u
#define EU_REG_PERF_STALL    0x048u
#define EU_REG_PERF_JOB      0x04Cu

#define EU_ID_VALUE          0x45555250u
#define EU_VERSION_VALUE     0x00010004u

/* ---------------------------------------------------------------------------
 * Register fields
 * --------------------------------------------------------------------------- */

#define EU_VERSION_MAJOR(v)  (((v) >> 16) & 0xFFFFu)
#define EU_VERSION_MINOR(v)  ((v) & 0xFFFFu)

#define EU_CTRL_ENABLE       (1u << 0)
#define EU_CTRL_ABORT        (1u << 1)

#define EU_STATUS_BUSY       (1u << 0)
#define EU_STATUS_PENDING    (1u << 1)
#define EU_STATUS_FLUSHING   (1u << 2)

#define EU_RING_BASE_ALIGN   128u
#define EU_RING_SIZE_MIN     2u
#define EU_RING_SIZE_MAX     4096u
#define EU_DESC_SIZE_SMALL   128u
#define EU_DESC_SIZE_LARGE   256u

#define EU_IRQ_DONE          (1u << 0)
#define EU_IRQ_JOB_ERR       (1u << 1)
#define EU_IRQ_FETCH_ERR     (1u << 2)
#define EU_IRQ_CPL_ERR       (1u << 3)
#define EU_IRQ_PROD_ERR      (1u << 4)

#define EU_ERR_INFO_RESP(v)  ((v) & 0x3u)
#define EU_ERR_INFO_SRC(v)   (((v) >> 4) & 0x7u)
#define EU_ERR_INFO_VALID    (1u << 8)
#define EU_ERR_SRC_FETCH     0u
#define EU_ERR_SRC_READ      1u
#define EU_ERR_SRC_WRITE     2u
#define EU_ERR_SRC_CPL       3u

/* ---------------------------------------------------------------------------
 * Descriptor word offsets (bytes)
 * --------------------------------------------------------------------------- */

#define EU_DESC_BYTES        128u
#define EU_DESC_CTRL         0x00u
#define EU_DESC_GEOM         0x04u
#define EU_DESC_RANGE        0x08u
#define EU_DESC_REPORT       0x0Cu
#define EU_DESC_REC_LIMIT    0x10u
#define EU_DESC_DCFAR        0x14u
#define EU_DESC_DSCALE       0x18u
#define EU_DESC_RCFAR        0x1Cu
#define EU_DESC_RSCALE       0x20u
#define EU_DESC_RESCALE      0x24u
#define EU_DESC_BASE_HI0     0x28u
#define EU_DESC_BASE_HI1     0x2Cu
#define EU_DESC_CUBE_BASE    0x30u
#define EU_DESC_CUBE_CHIRP   0x34u
#define EU_DESC_CUBE_CHAN    0x38u
#define EU_DESC_DC_BASE      0x3Cu
#define EU_DESC_DC_RANGE     0x40u
#define EU_DESC_DC_CHAN      0x44u
#define EU_DESC_PM_BASE      0x48u
#define EU_DESC_PM_ROW       0x4Cu
#define EU_DESC_REC_BASE     0x50u
#define EU_DESC_SNAP_BASE    0x54u
#define EU_DESC_SNAP_STRIDE  0x58u
#define EU_DESC_WIN_BASE     0x5Cu
#define EU_DESC_STATUS       0x60u
#define EU_DESC_ANG          0x80u
#define EU_DESC_TBL_BASE     0x84u
#define EU_DESC_TBL_BASE_HI  0x88u
#define EU_DESC_CM           0x90u
#define EU_DESC_CM_SCALE     0x94u
#define EU_DESC_CM_IN_BASE   0x98u
#define EU_DESC_CM_OUT_BASE  0x9Cu
#define EU_DESC_CM_BASE_HI   0xA0u
#define EU_DESC_CM_ROW       0xA4u
#define EU_DESC_DAR          0xB0u
#define EU_DESC_DAR_RATIO    0xB4u
#define EU_DESC_DAR_PM_BASE  0xB8u
#define EU_DESC_DAR_ROW      0xBCu

/* ---------------------------------------------------------------------------
 * Descriptor fields
 * --------------------------------------------------------------------------- */

#define EU_PASS_DOPPLER      1u
#define EU_PASS_RANGE        2u
#define EU_PASS_BOTH         3u

#define EU_CTRL_PASS(v)      ((uint32_t)(v) & 0x3u)
#define EU_CTRL_IRQ_EN       (1u << 2)
#define EU_CTRL_SNAP_EN      (1u << 3)
#define EU_CTRL_PEAK_EN      (1u << 4)
#define EU_CTRL_EDGE_ONESIDE (1u << 5)
#define EU_CTRL_COMBINE(v)   (((uint32_t)(v) & 0x3u) << 6)
#define EU_CTRL_FFT_LOG2(v)  (((uint32_t)(v) & 0xFu) << 8)
#define EU_CTRL_NCI_SHIFT(v) (((uint32_t)(v) & 0x1Fu) << 16)
#define EU_CTRL_ANG_EN       (1u << 24)
#define EU_CTRL_CM_EN        (1u << 25)
#define EU_CTRL_CM_INIT      (1u << 26)
#define EU_CTRL_DAR_EN       (1u << 27)
#define EU_CTRL_DC_BFP       (1u << 28)

#define EU_COMBINE_AND       0u
#define EU_COMBINE_OR        1u
#define EU_COMBINE_DOPPLER   2u
#define EU_COMBINE_RANGE     3u

#define EU_GEOM(chan, stage_scale) \
  (((uint32_t)(chan) & 0x1FFu) | (((uint32_t)(stage_scale) & 0x1FFu) << 16))
#define EU_SPAN(start, count) \
  (((uint32_t)(start) & 0x3FFu) | (((uint32_t)(count) & 0x7FFu) << 16))

#define EU_MODE_CA           0u
#define EU_MODE_GO           1u
#define EU_MODE_SO           2u
#define EU_MODE_OS           3u
#define EU_MODE_CM           4u
#define EU_MODE_SUM          5u

#define EU_CFAR(p, g, nlog2, mode, k)                                   \
  (((uint32_t)(p) & 0x7Fu) | (((uint32_t)(g) & 0xFu) << 8) |           \
   (((uint32_t)(nlog2) & 0x3u) << 12) | (((uint32_t)(mode) & 0x7u) << 16) | \
   (((uint32_t)(k) & 0xFFu) << 20))
#define EU_SCALE(m, e)       (((uint32_t)(m) & 0xFFFFu) | (((uint32_t)(e) & 0x1Fu) << 16))
#define EU_EDGE_SCALE(m, e, ke) (EU_SCALE(m, e) | (((uint32_t)(ke) & 0x7Fu) << 24))
#define EU_SCALE_BIAS        26

#define EU_ANG(a_log2, rows, e_log2, az_scale, el_scale)                    \
  (((uint32_t)(a_log2) & 0x7u) | (((uint32_t)(rows) & 0x1Fu) << 4) |         \
   (((uint32_t)(e_log2) & 0x7u) << 12) | (((uint32_t)(az_scale) & 0x7Fu) << 16) | \
   (((uint32_t)(el_scale) & 0x1Fu) << 24))

/* Clutter map: CM word, CM_BASE_HI word and map geometry */
#define EU_CM(wlog2, comb) \
  (((uint32_t)(wlog2) & 0xFu) | (((uint32_t)(comb) & 0x3u) << 8))
#define EU_CM_BASE_HI(in_hi, out_hi) \
  (((uint32_t)(in_hi) & 0xFFu) | (((uint32_t)(out_hi) & 0xFFu) << 8))
#define EU_CM_COMB_AND       0u
#define EU_CM_COMB_OR        1u
#define EU_CM_COMB_ALONE     2u
#define EU_CM_WORD_BYTES     8u
#define EU_CM_FRAC_BITS      32
#define EU_CM_MU_MASK        0x7FFFFFFFFFFFFFFFull

/* Ambiguity resolution: DAR word, ratio with 14 fraction bits */
#define EU_DAR(folds, log2d, pm_base_hi)                                   \
  (((uint32_t)(folds) & 0x7u) | (((uint32_t)(log2d) & 0xFu) << 8) |        \
   (((uint32_t)(pm_base_hi) & 0xFFu) << 16))
#define EU_DAR_RATIO_FRAC    14

/* Block-floating-point Doppler-cube word (DC_BFP), bin = k & 1, q = 1 for Q */
#define EU_BFP_EXP_MASK      0xFu
#define EU_BFP_EXP_MAX       9u
#define EU_BFP_MANT_BITS     7
#define EU_BFP_MANT_MASK     0x7Fu
#define EU_BFP_MANT_MAX      63
#define EU_BFP_MANT_SHIFT(bin, q) \
  (4u + 14u * ((uint32_t)(bin) & 1u) + 7u * ((uint32_t)(q) & 1u))
#define EU_BFP_EXP(w)        ((uint32_t)(w) & EU_BFP_EXP_MASK)
#define EU_BFP_EXP_USED(w) \
  (EU_BFP_EXP(w) > EU_BFP_EXP_MAX ? EU_BFP_EXP_MAX : EU_BFP_EXP(w))
#define EU_BFP_MANT(w, bin, q) \
  ((int32_t)((((uint32_t)(w) >> EU_BFP_MANT_SHIFT(bin, q)) & 0x7Fu) ^ 0x40u) - 0x40)
#define EU_BFP_PART(w, bin, q) (EU_BFP_MANT(w, bin, q) * (1 << EU_BFP_EXP_USED(w)))
#define EU_BFP_OFFSET(k)     (4u * ((uint32_t)(k) >> 1))
#define EU_BFP_LINE_BYTES(d) (2u * (uint32_t)(d))

/* Channel table entry, word 1 */
#define EU_TBL_POS(col, row, en, frac)                                       \
  (((uint32_t)(col) & 0x7Fu) | (((uint32_t)(row) & 0xFu) << 8) |             \
   ((en) ? (1u << 15) : 0u) | (((uint32_t)(frac) & 0xFFFu) << 16))
#define EU_TBL_ENTRY_BYTES   8u

/* ---------------------------------------------------------------------------
 * Completion status
 * --------------------------------------------------------------------------- */

#define EU_CPL_WORD          0x60u
#define EU_CPL_REC_COUNT     0x64u
#define EU_CPL_DROPPED       0x68u
#define EU_CPL_FFT_SAT       0x6Cu
#define EU_CPL_NCI_SAT       0x70u
#define EU_CPL_ERR_ADDR      0x74u
#define EU_CPL_ERR_INFO      0x78u
#define EU_CPL_ANG_SAT       0x7Cu

#define EU_CPL_CODE(v)       ((v) & 0xFFu)
#define EU_CPL_OVERFLOW      (1u << 8)
#define EU_CPL_RULE(v)       (((v) >> 16) & 0xFFu)
#define EU_CPL_DONE          (1u << 31)

#define EU_CODE_OK           1u
#define EU_CODE_CONFIG       2u
#define EU_CODE_AXI          3u
#define EU_CODE_ABORTED      4u

/* ---------------------------------------------------------------------------
 * Detection record
 * --------------------------------------------------------------------------- */

#define EU_REC_BYTES         16u
#define EU_REC_RANGE(w0)     ((w0) & 0x3FFu)
#define EU_REC_DOPPLER(w0)   (((w0) >> 16) & 0x1FFu)
#define EU_REC_DFLAG         (1u << 28)
#define EU_REC_RFLAG         (1u << 29)
#define EU_REC_EDGE          (1u << 30)
#define EU_REC_SNAP          (1u << 31)

/* Fold result in word 0 (DAR_EN), n in two's complement */
#define EU_REC_DAR_FOLD(w0)  ((int32_t)((((w0) >> 10) & 0xFu) ^ 0x8u) - 8)
#define EU_REC_DAR_HIT       (1u << 14)
#define EU_REC_DAR_MULTI     (1u << 15)

/* Angle words of a 32-byte record (ANG_EN) */
#define EU_REC_BYTES_ANG     32u
#define EU_REC_AZ_BIN(w4)    ((w4) & 0x7Fu)
#define EU_REC_EL_BIN(w4)    (((w4) >> 16) & 0x1Fu)
#define EU_REC_ANG_VALID     (1u << 31)
#define EU_LQ_OF_ZERO        0xFFFFu

#endif
