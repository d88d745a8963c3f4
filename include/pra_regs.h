#ifndef PRA_REGS_H
#define PRA_REGS_H

/* OFFSETS */
#define PRA_REG_ID            0x000u
#define PRA_REG_BUILD         0x004u
#define PRA_REG_JOB_DIM       0x010u
#define PRA_REG_JOB_SEARCH    0x014u
#define PRA_REG_JOB_QAM       0x018u
#define PRA_REG_JOB_ALPHA     0x01Cu
#define PRA_REG_JOB_N0        0x020u
#define PRA_REG_JOB_GAIN      0x024u
#define PRA_REG_JOB_PUSH      0x028u
#define PRA_REG_PUSH_CAUSE    0x02Cu
#define PRA_REG_QUEUE         0x030u
#define PRA_REG_STATUS        0x040u
#define PRA_REG_IRQ_ENABLE    0x044u
#define PRA_REG_FRAMING_SEQ   0x048u
#define PRA_REG_ROB_HWM       0x04Cu
#define PRA_REG_CNT_VECTORS   0x080u
#define PRA_REG_CNT_DROPPED   0x084u
#define PRA_REG_CNT_RETRY     0x088u
#define PRA_REG_CNT_FALLBACK  0x08Cu
#define PRA_REG_CNT_RANK_DEF  0x090u
#define PRA_REG_CNT_FRAMING   0x094u
#define PRA_REG_CNT_REFUSED   0x098u
#define PRA_REG_CNT_BUS_ERROR 0x09Cu
#define PRA_REG_CNT_PRECODED  0x0A0u
#define PRA_REG_CNT_DESC_DONE 0x0A4u
#define PRA_REG_CNT_DESC_ERROR 0x0A8u
#define PRA_REG_RING_BASE_LO  0x0C0u
#define PRA_REG_RING_BASE_HI  0x0C4u
#define PRA_REG_RING_SIZE     0x0C8u
#define PRA_REG_RING_TAIL     0x0CCu
#define PRA_REG_RING_HEAD     0x0D0u
#define PRA_REG_RING_CTRL     0x0D4u
#define PRA_REG_RING_STATUS   0x0D8u
#define PRA_REG_DMA_RD_OUT    0x0E0u
#define PRA_REG_DMA_RD_HWM    0x0E4u
#define PRA_REG_DMA_WR_OUT    0x0E8u

/* ID */
#define PRA_ID_VALUE          0x50520100u
#define PRA_ID_ID_SHIFT       16
#define PRA_ID_ID_MASK        0xFFFFu
#define PRA_ID_VERSION_SHIFT  0
#define PRA_ID_VERSION_MASK   0xFFFFu

/* BUILD */
#define PRA_BUILD_MAX_RX_SHIFT     0
#define PRA_BUILD_MAX_RX_MASK      0xFFu
#define PRA_BUILD_ENGINES_SHIFT    8
#define PRA_BUILD_ENGINES_MASK     0xFu
#define PRA_BUILD_MAX_LAYERS_SHIFT 12
#define PRA_BUILD_MAX_LAYERS_MASK  0xFu
#define PRA_BUILD_MAX_K_SHIFT      16
#define PRA_BUILD_MAX_K_MASK       0xFFu
#define PRA_BUILD_VARIANT_SHIFT    24
#define PRA_BUILD_VARIANT_MASK     0x1u

/* JOB_DIM */
#define PRA_JOB_DIM_N_RX_SHIFT       0
#define PRA_JOB_DIM_N_RX_MASK        0x7Fu
#define PRA_JOB_DIM_N_LAYERS_SHIFT   8
#define PRA_JOB_DIM_N_LAYERS_MASK    0xFu
#define PRA_JOB_DIM_GROUP_SIZE_SHIFT 16
#define PRA_JOB_DIM_GROUP_SIZE_MASK  0x1Fu
#define PRA_JOB_DIM_DOWNLINK_SHIFT   24
#define PRA_JOB_DIM_DOWNLINK_MASK    0x1u

/* JOB_SEARCH */
#define PRA_JOB_SEARCH_K_SHIFT        0
#define PRA_JOB_SEARCH_K_MASK         0x7Fu
#define PRA_JOB_SEARCH_SEGMENTS_SHIFT 8
#define PRA_JOB_SEARCH_SEGMENTS_MASK  0x1Fu
#define PRA_JOB_SEARCH_FILL_SHIFT     16
#define PRA_JOB_SEARCH_FILL_MASK      0x1u
#define PRA_JOB_SEARCH_MMSE_SHIFT     17
#define PRA_JOB_SEARCH_MMSE_MASK      0x1u

#define PRA_FILL_CLAMPED 0u
#define PRA_FILL_WORST   1u

/* JOB_QAM, layer j at bits 3j+2:3j */
#define PRA_JOB_QAM_SHIFT(j) (3 * (j))
#define PRA_JOB_QAM_MASK     0x7u

#define PRA_QAM_QPSK 0u
#define PRA_QAM_16   1u
#define PRA_QAM_64   2u
#define PRA_QAM_256  3u

/* JOB_ALPHA u8.8, JOB_N0 u0.32, JOB_GAIN u4.12 */
#define PRA_JOB_ALPHA_MASK 0xFFFFu
#define PRA_JOB_N0_MASK    0xFFFFFFFFu
#define PRA_JOB_GAIN_MASK  0xFFFFu

/* JOB_PUSH (read to push) */
#define PRA_JOB_PUSH_SEQ_SHIFT      0
#define PRA_JOB_PUSH_SEQ_MASK       0xFu
#define PRA_JOB_PUSH_ACCEPTED_SHIFT 4
#define PRA_JOB_PUSH_ACCEPTED_MASK  0x1u
#define PRA_JOB_PUSH_CAUSE_SHIFT    8
#define PRA_JOB_PUSH_CAUSE_MASK     0xFu

/* PUSH_CAUSE */
#define PRA_PUSH_CAUSE_SHIFT 0
#define PRA_PUSH_CAUSE_MASK  0xFu

#define PRA_CAUSE_NONE       0u
#define PRA_CAUSE_N_RX       1u
#define PRA_CAUSE_N_LAYERS   2u
#define PRA_CAUSE_K          3u
#define PRA_CAUSE_SEGMENTS   4u
#define PRA_CAUSE_GROUP_SIZE 5u
#define PRA_CAUSE_ALPHA      6u
#define PRA_CAUSE_N0         7u
#define PRA_CAUSE_QAM        8u
#define PRA_CAUSE_DOWNLINK   9u
#define PRA_CAUSE_QUEUE_FULL 10u
#define PRA_CAUSE_ALIGN      11u
#define PRA_CAUSE_NO_QUEUE   12u

/* QUEUE */
#define PRA_QUEUE_LEVEL_SHIFT    0
#define PRA_QUEUE_LEVEL_MASK     0xFu
#define PRA_QUEUE_NEXT_SEQ_SHIFT 8
#define PRA_QUEUE_NEXT_SEQ_MASK  0xFu
#define PRA_QUEUE_DEPTH          8u

/* STATUS and IRQ_ENABLE bits */
#define PRA_ST_FRAMING_ERROR  (1u << 0)
#define PRA_ST_RANK_DEFICIENT (1u << 1)
#define PRA_ST_PATHS_DROPPED  (1u << 2)
#define PRA_ST_RETRY          (1u << 3)
#define PRA_ST_FALLBACK       (1u << 4)
#define PRA_ST_PUSH_REFUSED   (1u << 5)
#define PRA_ST_BUS_ERROR      (1u << 6)
#define PRA_ST_APB_ERROR      (1u << 7)
#define PRA_ST_ROB_LATENCY    (1u << 8)
#define PRA_ST_DESC_DONE      (1u << 9)
#define PRA_ST_DESC_ERROR     (1u << 10)
#define PRA_ST_RING_REFUSED   (1u << 11)
#define PRA_ST_ALL            0xFFFu

/* FRAMING_SEQ, ROB_HWM */
#define PRA_FRAMING_SEQ_MASK 0xFu
#define PRA_ROB_HWM_MASK     0xFFu

/* Descriptor ring */
#define PRA_RING_BASE_LO_SHIFT 6
#define PRA_RING_BASE_LO_MASK  0x3FFFFFFu
#define PRA_RING_PTR_MASK      0xFFFFu
#define PRA_RING_CTRL_ENABLE   (1u << 0)
#define PRA_RING_CTRL_RESTART  (1u << 1)
#define PRA_RING_STATUS_IDLE   (1u << 0)
#define PRA_DMA_BURSTS_MASK    0xFFu

/* Descriptor, 64 bytes, byte offsets */
#define PRA_DESC_BYTES         64u
#define PRA_DESC_JOB_DIM       0u
#define PRA_DESC_JOB_SEARCH    4u
#define PRA_DESC_JOB_QAM       8u
#define PRA_DESC_JOB_ALPHA     12u
#define PRA_DESC_JOB_N0        16u
#define PRA_DESC_JOB_GAIN      20u
#define PRA_DESC_H_ADDR        32u
#define PRA_DESC_Y_ADDR        40u
#define PRA_DESC_LLR_ADDR      48u
#define PRA_DESC_STATUS_ADDR   56u
#define PRA_DESC_ALIGN         64u

/* Descriptor status word */
#define PRA_DSTAT_CAUSE_SHIFT     0
#define PRA_DSTAT_CAUSE_MASK      0xFu
#define PRA_DSTAT_BUS_ERROR       (1u << 4)
#define PRA_DSTAT_RECORDS_SHIFT   8
#define PRA_DSTAT_RECORDS_MASK    0x1Fu
#define PRA_DSTAT_SEQ_SHIFT       16
#define PRA_DSTAT_SEQ_MASK        0xFu
#define PRA_DSTAT_DONE            (1u << 31)
#define PRA_LLR_RECORD_STRIDE     64u

#endif
