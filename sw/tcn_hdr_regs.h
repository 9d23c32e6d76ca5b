#ifndef TCN_HDR_REGS_H
#define TCN_HDR_REGS_H

/* control and status */
#define TCN_ID                 0x000u
#define TCN_VERSION            0x004u
#define TCN_CTRL               0x008u
#define TCN_STATUS             0x00Cu
#define TCN_IRQ_STATUS         0x010u
#define TCN_IRQ_ENABLE         0x014u
#define TCN_PUSH_RESULT        0x018u
#define TCN_JOBS_DONE          0x01Cu
#define TCN_LAST_DONE          0x020u
#define TCN_FRAMES_DROPPED     0x024u
#define TCN_SEQ_ERRORS         0x028u
#define TCN_AXI_ERRORS         0x02Cu
#define TCN_ERR_INFO           0x030u
#define TCN_ERR_ADDR_LO        0x034u
#define TCN_ERR_ADDR_HI        0x038u
#define TCN_PROTO_ERRORS       0x03Cu
#define TCN_LAST_INGESTED      0x040u
#define TCN_FRAME_ERRORS       0x044u

#define TCN_ID_VALUE           0x54434E48u
#define TCN_VERSION_VALUE      0x00010000u

/* CTRL */
#define TCN_CTRL_PUSH          (1u << 0)
#define TCN_CTRL_ABORT         (1u << 1)

/* STATUS */
#define TCN_STATUS_QUEUE_COUNT_SHIFT 0
#define TCN_STATUS_QUEUE_COUNT_MASK  0x7u
#define TCN_STATUS_INGEST_BUSY (1u << 4)
#define TCN_STATUS_MERGE_BUSY  (1u << 5)
#define TCN_STATUS_HALTED      (1u << 6)
#define TCN_STATUS_DRAINING    (1u << 7)

/* IRQ_STATUS and IRQ_ENABLE */
#define TCN_IRQ_JOB_DONE       (1u << 0)
#define TCN_IRQ_INGEST_DONE    (1u << 1)
#define TCN_IRQ_FRAME_ERROR    (1u << 2)
#define TCN_IRQ_SEQUENCE_ERROR (1u << 3)
#define TCN_IRQ_AXI_ERROR      (1u << 4)
#define TCN_IRQ_ABORTED        (1u << 5)
#define TCN_IRQ_PUSH_REFUSED   (1u << 6)
#define TCN_IRQ_PROTOCOL_ERROR (1u << 7)
#define TCN_IRQ_FRAME_DROPPED  (1u << 8)

/* PUSH_RESULT codes */
#define TCN_PUSH_OK            0u
#define TCN_PUSH_QUEUE_FULL    1u
#define TCN_PUSH_HALTED        2u
#define TCN_PUSH_MODE          3u
#define TCN_PUSH_REF_INDEX     4u
#define TCN_PUSH_SIZE          5u
#define TCN_PUSH_GAIN          6u
#define TCN_PUSH_ALIGNMENT     7u
#define TCN_PUSH_PITCH         8u
#define TCN_PUSH_FEATURE       9u
#define TCN_PUSH_PEDESTAL      10u

/* LAST_DONE */
#define TCN_LAST_DONE_JOB_ID_MASK     0xFFFFu
#define TCN_LAST_DONE_FRAME_ERROR     (1u << 16)
#define TCN_LAST_DONE_SEQUENCE_ERROR  (1u << 17)

/* ERR_INFO */
#define TCN_ERR_INFO_VALID       (1u << 0)
#define TCN_ERR_INFO_WRITE       (1u << 1)
#define TCN_ERR_INFO_RESP_SHIFT  2
#define TCN_ERR_INFO_TAG_SHIFT   4
#define TCN_ERR_INFO_CLIENT_SHIFT 8
#define TCN_ERR_INFO_JOB_ID_SHIFT 16

/* descriptor staging */
#define TCN_DESC_CTRL          0x100u
#define TCN_DESC_SIZE          0x104u
#define TCN_DESC_JOB_ID        0x108u
#define TCN_DESC_MERGE         0x10Cu
#define TCN_DESC_LEVELS        0x110u
#define TCN_DESC_DEFECT        0x114u
#define TCN_DESC_TIMEOUT       0x118u
#define TCN_DESC_DENOISE       0x11Cu
#define TCN_DESC_DN_STRENGTH(n) (0x120u + 4u * (n))
#define TCN_DESC_IN_BASE_LO    0x130u
#define TCN_DESC_IN_BASE_HI    0x134u
#define TCN_DESC_FRAME_PITCH   0x138u
#define TCN_DESC_OUT_BASE_LO   0x140u
#define TCN_DESC_OUT_BASE_HI   0x144u
#define TCN_DESC_OUT_STRIDE    0x148u
#define TCN_DESC_STATS_BASE_LO 0x150u
#define TCN_DESC_STATS_BASE_HI 0x154u
#define TCN_DESC_ALIGN         0x158u

/* DESC_CTRL fields */
#define TCN_DESC_CTRL_MODE_SHIFT      0
#define TCN_DESC_CTRL_FRAMES_SHIFT    4
#define TCN_DESC_CTRL_REF_INDEX_SHIFT 8
#define TCN_DESC_CTRL_BAYER_SHIFT     12
#define TCN_DESC_CTRL_ALIGN           (1u << 16)
#define TCN_DESC_CTRL_PYRAMID         (1u << 17)
#define TCN_DESC_CTRL_DEFECT          (1u << 18)
#define TCN_DESC_CTRL_DENOISE         (1u << 19)
#define TCN_DESC_CTRL_CURVE           (1u << 20)
#define TCN_DESC_CTRL_STATS           (1u << 21)
#define TCN_DESC_CTRL_EXP_MATCH       (1u << 22)
#define TCN_DESC_CTRL_CURVE_BANK      (1u << 23)

#define TCN_MODE_VIDEO         0u
#define TCN_MODE_BURST         1u
#define TCN_MODE_BRACKET       2u

/* DESC_SIZE, DESC_MERGE and DESC_LEVELS fields */
#define TCN_DESC_SIZE_WIDTH_SHIFT     0
#define TCN_DESC_SIZE_HEIGHT_SHIFT    16
#define TCN_DESC_MERGE_K_SHIFT        0
#define TCN_DESC_MERGE_PEDESTAL_SHIFT 16
#define TCN_DESC_LEVELS_CLIP_SHIFT    0
#define TCN_DESC_LEVELS_CEILING_SHIFT 16
#define TCN_DESC_ALIGN_MARGIN_SHIFT   0

/* output curve banks: word j holds points 2j and 2j+1 */
#define TCN_CURVE_BANK(b)      (0x800u + 0x400u * (b))
#define TCN_CURVE_WORD(b, j)   (TCN_CURVE_BANK(b) + 4u * (j))
#define TCN_CURVE_WORDS        129u
#define TCN_CURVE_POINTS       257u
#define TCN_CURVE_EVEN_SHIFT   0
#define TCN_CURVE_ODD_SHIFT    16
#define TCN_CURVE_POINT_MASK   0x3FFFu

/* per-frame blocks */
#define TCN_FRAME_BASE(f)      (0x200u + 0x20u * (f))
#define TCN_FRAME_GAIN(f)      (TCN_FRAME_BASE(f) + 0x00u)
#define TCN_FRAME_BLACK01(f)   (TCN_FRAME_BASE(f) + 0x04u)
#define TCN_FRAME_BLACK23(f)   (TCN_FRAME_BASE(f) + 0x08u)
#define TCN_FRAME_NOISE(f, c)  (TCN_FRAME_BASE(f) + 0x10u + 4u * (c))

#define TCN_FRAME_GAIN_GAIN_SHIFT     0
#define TCN_FRAME_GAIN_EXP_SHIFT      16
#define TCN_FRAME_NOISE_A_SHIFT       0
#define TCN_FRAME_NOISE_B_SHIFT       16

#endif
