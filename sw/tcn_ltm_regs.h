#ifndef TCN_LTM_REGS_H
#define TCN_LTM_REGS_H

/* control and status */
#define TCN_LTM_ID                  0x000u
#define TCN_LTM_VERSION             0x004u
#define TCN_LTM_CTRL                0x008u
#define TCN_LTM_STATUS              0x00Cu
#define TCN_LTM_IRQ_STATUS          0x010u
#define TCN_LTM_IRQ_ENABLE          0x014u
#define TCN_LTM_PUSH_RESULT         0x018u
#define TCN_LTM_JOBS_DONE           0x01Cu
#define TCN_LTM_LAST_DONE           0x020u
#define TCN_LTM_AXI_ERRORS          0x02Cu
#define TCN_LTM_ERR_INFO            0x030u
#define TCN_LTM_ERR_ADDR_LO         0x034u
#define TCN_LTM_ERR_ADDR_HI         0x038u
#define TCN_LTM_PROTO_ERRORS        0x03Cu

#define TCN_LTM_ID_VALUE            0x54434E4Cu
#define TCN_LTM_VERSION_VALUE       0x00010000u

/* CTRL */
#define TCN_LTM_CTRL_PUSH           (1u << 0)
#define TCN_LTM_CTRL_ABORT          (1u << 1)

/* STATUS */
#define TCN_LTM_STATUS_QUEUE_COUNT_SHIFT 0
#define TCN_LTM_STATUS_QUEUE_COUNT_MASK  0x7u
#define TCN_LTM_STATUS_BUSY         (1u << 4)
#define TCN_LTM_STATUS_PASS_SHIFT   5
#define TCN_LTM_STATUS_PASS_MASK    0x3u
#define TCN_LTM_STATUS_LEVEL_SHIFT  8
#define TCN_LTM_STATUS_LEVEL_MASK   0x7u
#define TCN_LTM_STATUS_HALTED       (1u << 12)
#define TCN_LTM_STATUS_DRAINING     (1u << 13)

/* pass codes of STATUS.PASS and ERR_INFO.PASS */
#define TCN_LTM_PASS_PYRAMID        0u
#define TCN_LTM_PASS_RECON          1u
#define TCN_LTM_PASS_APPLY          2u
#define TCN_LTM_PASS_FUSED          3u

/* IRQ_STATUS and IRQ_ENABLE */
#define TCN_LTM_IRQ_JOB_DONE        (1u << 0)
#define TCN_LTM_IRQ_AXI_ERROR       (1u << 1)
#define TCN_LTM_IRQ_ABORTED         (1u << 2)
#define TCN_LTM_IRQ_PUSH_REFUSED    (1u << 3)
#define TCN_LTM_IRQ_PROTOCOL_ERROR  (1u << 4)
#define TCN_LTM_IRQ_ALL             0x1Fu

/* PUSH_RESULT codes, the lowest failing one is reported */
#define TCN_LTM_PUSH_RESULT_MASK    0xFu
#define TCN_LTM_PUSH_OK             0u
#define TCN_LTM_PUSH_HALTED         1u
#define TCN_LTM_PUSH_QUEUE_FULL     2u
#define TCN_LTM_PUSH_SIZE           3u
#define TCN_LTM_PUSH_LEVELS         4u
#define TCN_LTM_PUSH_ALIGNMENT      5u
#define TCN_LTM_PUSH_STRIDE         6u
#define TCN_LTM_PUSH_GAIN_LIMITS    7u
#define TCN_LTM_PUSH_WEIGHT         8u
#define TCN_LTM_PUSH_OUT_PEDESTAL   9u

/* LAST_DONE */
#define TCN_LTM_LAST_DONE_JOB_ID_MASK 0xFFFFu

/* ERR_INFO */
#define TCN_LTM_ERR_INFO_VALID        (1u << 0)
#define TCN_LTM_ERR_INFO_WRITE        (1u << 1)
#define TCN_LTM_ERR_INFO_RESP_SHIFT   2
#define TCN_LTM_ERR_INFO_RESP_MASK    0x3u
#define TCN_LTM_ERR_INFO_PASS_SHIFT   4
#define TCN_LTM_ERR_INFO_PASS_MASK    0x3u
#define TCN_LTM_ERR_INFO_SOURCE_SHIFT 8
#define TCN_LTM_ERR_INFO_SOURCE_MASK  0x3u
#define TCN_LTM_ERR_INFO_JOB_ID_SHIFT 16
#define TCN_LTM_ERR_INFO_JOB_ID_MASK  0xFFFFu
#define TCN_LTM_ERR_ADDR_HI_MASK      0xFFu

/* ERR_INFO.SOURCE of a read error */
#define TCN_LTM_SOURCE_RD_RAW         0u
#define TCN_LTM_SOURCE_RD_PLANE       1u
#define TCN_LTM_SOURCE_RD_COARSE_E    2u

/* ERR_INFO.SOURCE of a write error */
#define TCN_LTM_SOURCE_WR_OUTPUT      0u
#define TCN_LTM_SOURCE_WR_LEVELS      1u
#define TCN_LTM_SOURCE_WR_RECON       2u
#define TCN_LTM_SOURCE_WR_HIST        3u

/* descriptor staging */
#define TCN_LTM_DESC_CTRL             0x100u
#define TCN_LTM_DESC_SIZE             0x104u
#define TCN_LTM_DESC_JOB_ID           0x108u
#define TCN_LTM_DESC_IN_PEDESTAL      0x10Cu
#define TCN_LTM_DESC_IN_CLIP          0x110u
#define TCN_LTM_DESC_OUT              0x114u
#define TCN_LTM_DESC_WEIGHT0          0x118u
#define TCN_LTM_DESC_WEIGHT1          0x11Cu
#define TCN_LTM_DESC_GAIN_LIMITS      0x120u
#define TCN_LTM_DESC_HIST             0x124u
#define TCN_LTM_DESC_IN_BASE_LO       0x130u
#define TCN_LTM_DESC_IN_BASE_HI       0x134u
#define TCN_LTM_DESC_IN_STRIDE        0x138u
#define TCN_LTM_DESC_OUT_BASE_LO      0x140u
#define TCN_LTM_DESC_OUT_BASE_HI      0x144u
#define TCN_LTM_DESC_OUT_STRIDE       0x148u
#define TCN_LTM_DESC_LEVEL_BASE_LO    0x150u
#define TCN_LTM_DESC_LEVEL_BASE_HI    0x154u
#define TCN_LTM_DESC_E_BASE_LO        0x158u
#define TCN_LTM_DESC_E_BASE_HI        0x15Cu
#define TCN_LTM_DESC_GAIN_IN_BASE_LO  0x160u
#define TCN_LTM_DESC_GAIN_IN_BASE_HI  0x164u
#define TCN_LTM_DESC_GAIN_OUT_BASE_LO 0x168u
#define TCN_LTM_DESC_GAIN_OUT_BASE_HI 0x16Cu
#define TCN_LTM_DESC_HIST_BASE_LO     0x170u
#define TCN_LTM_DESC_HIST_BASE_HI     0x174u

/* DESC_CTRL fields */
#define TCN_LTM_DESC_CTRL_SEQ_FUSED   (1u << 0)
#define TCN_LTM_DESC_CTRL_LEVELS_SHIFT 1
#define TCN_LTM_DESC_CTRL_LEVELS_MASK 0x7u
#define TCN_LTM_DESC_CTRL_BAYER_SHIFT 4
#define TCN_LTM_DESC_CTRL_BAYER_MASK  0x3u
#define TCN_LTM_DESC_CTRL_IN_16       (1u << 6)
#define TCN_LTM_DESC_CTRL_OUT_14      (1u << 7)
#define TCN_LTM_DESC_CTRL_GAIN_IN     (1u << 8)
#define TCN_LTM_DESC_CTRL_HIST        (1u << 9)
#define TCN_LTM_DESC_CTRL_CURVE_BANK  (1u << 10)

#define TCN_LTM_SEQ_THREE_PASS        0u
#define TCN_LTM_SEQ_FUSED             1u

#define TCN_LTM_BAYER_RGGB            0u
#define TCN_LTM_BAYER_GRBG            1u
#define TCN_LTM_BAYER_GBRG            2u
#define TCN_LTM_BAYER_BGGR            3u

/* DESC_SIZE */
#define TCN_LTM_DESC_SIZE_WIDTH_SHIFT   0
#define TCN_LTM_DESC_SIZE_WIDTH_MASK    0x3FFFu
#define TCN_LTM_DESC_SIZE_HEIGHT_SHIFT  16
#define TCN_LTM_DESC_SIZE_HEIGHT_MASK   0x1FFFu

/* DESC_JOB_ID, DESC_IN_PEDESTAL and DESC_IN_CLIP */
#define TCN_LTM_DESC_JOB_ID_MASK        0xFFFFu
#define TCN_LTM_DESC_IN_PEDESTAL_MASK   0xFFFFFu
#define TCN_LTM_DESC_IN_CLIP_MASK       0xFFFFFu

/* DESC_OUT */
#define TCN_LTM_DESC_OUT_PEDESTAL_SHIFT 0
#define TCN_LTM_DESC_OUT_PEDESTAL_MASK  0x3FFFu
#define TCN_LTM_DESC_OUT_SHIFT_SHIFT    16
#define TCN_LTM_DESC_OUT_SHIFT_MASK     0x1Fu

/* DESC_WEIGHT0 and DESC_WEIGHT1, unsigned Q1.8 */
#define TCN_LTM_DESC_WEIGHT_R_SHIFT     0
#define TCN_LTM_DESC_WEIGHT_GR_SHIFT    16
#define TCN_LTM_DESC_WEIGHT_GB_SHIFT    0
#define TCN_LTM_DESC_WEIGHT_B_SHIFT     16
#define TCN_LTM_DESC_WEIGHT_MASK        0x1FFu
#define TCN_LTM_WEIGHT_ONE              256u

/* DESC_GAIN_LIMITS, signed Q4.11 */
#define TCN_LTM_DESC_GAIN_MIN_SHIFT     0
#define TCN_LTM_DESC_GAIN_MAX_SHIFT     16
#define TCN_LTM_DESC_GAIN_MASK          0xFFFFu

/* DESC_HIST */
#define TCN_LTM_DESC_HIST_LOW_SHIFT     0
#define TCN_LTM_DESC_HIST_LOW_MASK      0xFFFFu
#define TCN_LTM_DESC_HIST_SHIFT_SHIFT   16
#define TCN_LTM_DESC_HIST_SHIFT_MASK    0xFu

/* base addresses and strides */
#define TCN_LTM_DESC_BASE_HI_MASK       0xFFu
#define TCN_LTM_DESC_STRIDE_MASK        0xFFFFFFu
#define TCN_LTM_ALIGN                   16u

/* frame limits */
#define TCN_LTM_MIN_SIZE                64u
#define TCN_LTM_MAX_WIDTH               8192u
#define TCN_LTM_MAX_HEIGHT              6144u
#define TCN_LTM_MIN_LEVELS              2u
#define TCN_LTM_MAX_LEVELS              5u
#define TCN_LTM_QUEUE_DEPTH             4u

/* curve banks: bank b at 0x800 + 0x400 b */
#define TCN_LTM_CURVE_BANK(b)           (0x800u + 0x400u * (b))
#define TCN_LTM_CURVE_BASE(b, i)        (TCN_LTM_CURVE_BANK(b) + 0x000u + 4u * (i))
#define TCN_LTM_CURVE_DETAIL(b, k, j)   (TCN_LTM_CURVE_BANK(b) + 0x100u + 0x40u * ((k) - 1u) + 4u * ((j) - 1u))
#define TCN_LTM_CURVE_RANGE(b, i)       (TCN_LTM_CURVE_BANK(b) + 0x200u + 4u * (i))
#define TCN_LTM_CURVE_BASE_POINTS       33u
#define TCN_LTM_CURVE_DETAIL_CURVES     4u
#define TCN_LTM_CURVE_DETAIL_POINTS     16u
#define TCN_LTM_CURVE_RANGE_POINTS      16u
#define TCN_LTM_CURVE_POINT_MASK        0xFFFFu
#define TCN_LTM_CURVE_RANGE_MASK        0xFFu

/* histogram record */
#define TCN_LTM_HIST_RECORD_WORDS       68u
#define TCN_LTM_HIST_BINS               64u
#define TCN_LTM_HIST_CLIP_WORD          64u

#endif
