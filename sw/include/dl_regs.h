/* Delos-MIMO registers, descriptor and completion record */
#ifndef DL_REGS_H
#define DL_REGS_H

#include <stdint.h>

/* Global registers */
#define DL_REG_ID               0x000u
#define DL_REG_PARAMS           0x004u
#define DL_REG_CTRL             0x008u
#define DL_REG_STATUS           0x00Cu
#define DL_REG_IRQ_SUMMARY      0x010u

#define DL_ID_VALUE             0x444C4D31u

#define DL_PARAMS_STREAMS_SHIFT 0
#define DL_PARAMS_STREAMS_MASK  0x3Fu
#define DL_PARAMS_LAYERS_SHIFT  8
#define DL_PARAMS_LAYERS_MASK   0x1Fu
#define DL_PARAMS_ENGINES_SHIFT 16
#define DL_PARAMS_ENGINES_MASK  0x7u

#define DL_CTRL_ENABLE          (1u << 0)
#define DL_STATUS_IDLE          (1u << 0)

/* Cell contexts */
#define DL_NUM_CELLS            8u
#define DL_CELL_BASE            0x100u
#define DL_CELL_STRIDE          0x080u
#define DL_CELL_REG(cell, off)  (DL_CELL_BASE + (uint32_t)(cell) * DL_CELL_STRIDE + (off))

#define DL_CELL_CTRL            0x00u
#define DL_CELL_STATUS          0x04u
#define DL_CELL_WIN_BASE_LO     0x08u
#define DL_CELL_WIN_BASE_HI     0x0Cu
#define DL_CELL_WIN_LIMIT_LO    0x10u
#define DL_CELL_WIN_LIMIT_HI    0x14u
#define DL_CELL_WEIGHT          0x18u
#define DL_CELL_DEADLINE        0x1Cu
#define DL_CELL_DRING_BASE_LO   0x20u
#define DL_CELL_DRING_BASE_HI   0x24u
#define DL_CELL_DRING_SIZE      0x28u
#define DL_CELL_DRING_PROD      0x2Cu
#define DL_CELL_DRING_CONS      0x30u
#define DL_CELL_CRING_BASE_LO   0x34u
#define DL_CELL_CRING_BASE_HI   0x38u
#define DL_CELL_CRING_SIZE      0x3Cu
#define DL_CELL_CRING_PROD      0x40u
#define DL_CELL_CRING_CONS      0x44u
#define DL_CELL_IRQ_STATUS      0x48u
#define DL_CELL_IRQ_ENABLE      0x4Cu
#define DL_CELL_COALESCE        0x50u
#define DL_CELL_ERR_CODE        0x54u
#define DL_CELL_ERR_ADDR_LO     0x58u
#define DL_CELL_ERR_ADDR_HI     0x5Cu
#define DL_CELL_CNT_CYCLES      0x60u
#define DL_CELL_CNT_ITERS       0x64u
#define DL_CELL_CNT_DEGRADED    0x68u
#define DL_CELL_CNT_DLMISS      0x6Cu
#define DL_CELL_CNT_JOBS        0x70u

/* Cell CTRL and STATUS */
#define DL_CELL_CTRL_ENABLE             (1u << 0)
#define DL_CELL_CTRL_ABORT_ON_DEADLINE  (1u << 1)
#define DL_CELL_CTRL_ABORT              (1u << 2)

#define DL_CELL_STATUS_BUSY             (1u << 0)
#define DL_CELL_STATUS_ABORTING         (1u << 1)
#define DL_CELL_STATUS_HALTED           (1u << 2)
#define DL_CELL_STATUS_DEADLINE_MISS    (1u << 3)

/* Interrupt status and enable */
#define DL_IRQ_COMPLETION               (1u << 0)
#define DL_IRQ_RING_ERROR               (1u << 1)
#define DL_IRQ_DEADLINE_MISS            (1u << 2)

/* Context fields */
#define DL_ADDR_HI_MASK                 0xFFu
#define DL_WIN_LINE_MASK                0x3Fu
#define DL_WEIGHT_MASK                  0xFu
#define DL_WEIGHT_MAX                   8u
#define DL_RING_SIZE_MIN                2u
#define DL_RING_SIZE_MAX                1024u
#define DL_RING_INDEX_MASK              0x7FFu

#define DL_COALESCE_COUNT_SHIFT         0
#define DL_COALESCE_COUNT_MASK          0xFFu
#define DL_COALESCE_TIMER_SHIFT         8
#define DL_COALESCE_TIMER_MASK          0xFFFFFFu
#define DL_COALESCE(count, timer) \
    ((((uint32_t)(count) & DL_COALESCE_COUNT_MASK) << DL_COALESCE_COUNT_SHIFT) | \
     (((uint32_t)(timer) & DL_COALESCE_TIMER_MASK) << DL_COALESCE_TIMER_SHIFT))

/* Ring error codes in ERR_CODE */
enum dl_ring_error {
    DL_RING_ERR_DESC_READ    = 0x80,
    DL_RING_ERR_DESC_WINDOW  = 0x81,
    DL_RING_ERR_CMPL_WRITE   = 0x82,
    DL_RING_ERR_CMPL_WINDOW  = 0x83,
    DL_RING_ERR_PROD_OVERRUN = 0x84
};

/* Descriptor, one 64-byte ring entry */
struct dl_desc {
    uint32_t w0_cell_mode_slot;
    uint32_t w1_prb;
    uint32_t w2_shape;
    uint32_t w3_qm;
    uint32_t w4_tp_cap;
    uint32_t iter_budget;
    uint32_t deadline;
    uint32_t llr_stride;
    uint32_t iq_lo;
    uint32_t h_lo;
    uint32_t noise_lo;
    uint32_t llr_lo;
    uint32_t sinr_lo;
    uint32_t addr_hi;
    uint32_t sinr_hi;
    uint32_t tag;
};

#define DL_DESC_CELL_SHIFT       0
#define DL_DESC_CELL_MASK        0x7u
#define DL_DESC_MODE_SHIFT       8
#define DL_DESC_MODE_MASK        0x1u
#define DL_DESC_SLOT_SHIFT       16
#define DL_DESC_SLOT_MASK        0xFFFFu

#define DL_DESC_PRB_START_SHIFT  0
#define DL_DESC_PRB_START_MASK   0x1FFu
#define DL_DESC_PRB_COUNT_SHIFT  16
#define DL_DESC_PRB_COUNT_MASK   0x1FFu

#define DL_DESC_SYMBOLS_SHIFT    0
#define DL_DESC_SYMBOLS_MASK     0xFu
#define DL_DESC_STREAMS_SHIFT    8
#define DL_DESC_STREAMS_MASK     0x3Fu
#define DL_DESC_LAYERS_SHIFT     16
#define DL_DESC_LAYERS_MASK      0x1Fu
#define DL_DESC_CHBLK_SHIFT      24
#define DL_DESC_CHBLK_MASK       0x3u

#define DL_DESC_QM_SHIFT(layer)  (2u * (uint32_t)(layer))
#define DL_DESC_QM_MASK          0x3u

#define DL_DESC_TP_SHIFT         0
#define DL_DESC_TP_MASK          0xFFFFu
#define DL_DESC_CAP_SHIFT        16
#define DL_DESC_CAP_MASK         0x1Fu

#define DL_DESC_IQ_HI_SHIFT      0
#define DL_DESC_H_HI_SHIFT       8
#define DL_DESC_NOISE_HI_SHIFT   16
#define DL_DESC_LLR_HI_SHIFT     24
#define DL_DESC_SINR_HI_SHIFT    0

/* Reserved bits, which must be zero */
#define DL_DESC_W0_RESERVED      0x0000FEF8u
#define DL_DESC_W1_RESERVED      0xFE00FE00u
#define DL_DESC_W2_RESERVED      0xFCE0C0F0u
#define DL_DESC_W4_RESERVED      0xFFE00000u
#define DL_DESC_W14_RESERVED     0xFFFFFF00u

#define DL_PRB_MAX               273u
#define DL_SYMBOLS_MAX           14u
#define DL_CAP_MAX               16u
#define DL_ADDR_ALIGN            64u

enum dl_mode {
    DL_MODE_MMSE = 0,
    DL_MODE_LAS  = 1
};

enum dl_qm {
    DL_QM_QPSK   = 0,
    DL_QM_16QAM  = 1,
    DL_QM_64QAM  = 2,
    DL_QM_256QAM = 3
};

enum dl_chblk {
    DL_CHBLK_1PRB = 0,
    DL_CHBLK_2PRB = 1,
    DL_CHBLK_4PRB = 2
};

/* Completion record, one 32-byte ring entry */
struct dl_cmpl {
    uint32_t c0_status;
    uint32_t tag;
    uint32_t res_done;
    uint32_t cycles;
    uint32_t iters;
    uint32_t degraded;
    uint32_t err_addr_lo;
    uint32_t c7_addr_hi_slot;
};

#define DL_CMPL_STATUS_SHIFT        0
#define DL_CMPL_STATUS_MASK         0xFFu
#define DL_CMPL_CODE_SHIFT          8
#define DL_CMPL_CODE_MASK           0xFFu
#define DL_CMPL_CELL_SHIFT          16
#define DL_CMPL_CELL_MASK           0x7u
#define DL_CMPL_FLAG_DEADLINE_MISS  (1u << 24)
#define DL_CMPL_FLAG_SINGULAR       (1u << 25)

#define DL_CMPL_ADDR_HI_SHIFT       0
#define DL_CMPL_ADDR_HI_MASK        0xFFu
#define DL_CMPL_SLOT_SHIFT          16
#define DL_CMPL_SLOT_MASK           0xFFFFu

enum dl_status {
    DL_STATUS_OK            = 0,
    DL_STATUS_DESC_ERROR    = 1,
    DL_STATUS_READ_ERROR    = 2,
    DL_STATUS_WRITE_ERROR   = 3,
    DL_STATUS_WINDOW_ERROR  = 4,
    DL_STATUS_ABORTED       = 5,
    DL_STATUS_DEADLINE_KILL = 6
};

/* Error codes in C0[15:8] */
enum dl_error {
    DL_ERR_NONE              = 0x00,

    DL_ERR_CELL_MISMATCH     = 0x01,
    DL_ERR_RESERVED          = 0x02,
    DL_ERR_PRB_START         = 0x03,
    DL_ERR_PRB_COUNT         = 0x04,
    DL_ERR_PRB_RANGE         = 0x05,
    DL_ERR_SYMBOLS           = 0x06,
    DL_ERR_STREAMS           = 0x07,
    DL_ERR_LAYERS            = 0x08,
    DL_ERR_LAYERS_STREAMS    = 0x09,
    DL_ERR_CHBLK             = 0x0A,
    DL_ERR_CAP               = 0x0B,
    DL_ERR_UNUSED_LAYER      = 0x0C,
    DL_ERR_ADDR_ALIGN        = 0x0D,
    DL_ERR_STRIDE_ALIGN      = 0x0E,
    DL_ERR_STRIDE_SMALL      = 0x0F,

    DL_ERR_WIN_IQ            = 0x10,
    DL_ERR_WIN_H             = 0x11,
    DL_ERR_WIN_NOISE         = 0x12,
    DL_ERR_WIN_LLR           = 0x13,
    DL_ERR_WIN_SINR          = 0x14,
    DL_ERR_WIN_BURST         = 0x18,

    DL_ERR_READ_IQ           = 0x20,
    DL_ERR_READ_H            = 0x21,
    DL_ERR_READ_NOISE        = 0x22,

    DL_ERR_WRITE             = 0x30,

    DL_ERR_ABORT_READ        = 0x50,
    DL_ERR_ABORT_UNREAD      = 0x51,

    DL_ERR_DEADLINE          = 0x60
};

/* Size checks */
#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct dl_desc) == 64, "descriptor must be 64 bytes");
_Static_assert(sizeof(struct dl_cmpl) == 32, "completion record must be 32 bytes");
#else
typedef char dl_desc_size_check[(sizeof(struct dl_desc) == 64) ? 1 : -1];
typedef char dl_cmpl_size_check[(sizeof(struct dl_cmpl) == 32) ? 1 : -1];
#endif

/* Field helpers */
#define DL_FIELD(value, shift, mask)   (((uint32_t)(value) & (mask)) << (shift))
#define DL_GET(word, shift, mask)      (((uint32_t)(word) >> (shift)) & (mask))

static inline uint32_t dl_qm_bits(uint32_t qm_code)
{
    return 2u * (qm_code + 1u);
}

static inline uint32_t dl_chblk_prbs(uint32_t chblk_code)
{
    return 1u << chblk_code;
}

static inline uint32_t dl_ring_used(uint32_t prod, uint32_t cons, uint32_t size)
{
    return (prod - cons) & (2u * size - 1u);
}

static inline uint32_t dl_ring_next(uint32_t index, uint32_t size)
{
    return (index + 1u) & (2u * size - 1u);
}

static inline uint64_t dl_desc_addr(uint32_t lo, uint32_t addr_hi, uint32_t shift)
{
    return ((uint64_t)((addr_hi >> shift) & DL_ADDR_HI_MASK) << 32) | lo;
}

#endif
